#include <array>
#include <cmath>
#include <cstdio>
#include <deque>
#include <fstream>
#include <iterator>
#include <unistd.h>

#include "tests_common.h"

namespace tb {

namespace {

constexpr uint64_t kTmboc = 0x20000051u;
constexpr uint32_t kHalfBin = 13120;
constexpr uint16_t kJobWord8 = 0x234;
constexpr uint64_t kOtherImage = 0x0000'0000'9000'0000ull;
constexpr uint64_t kStreamSamples = 3'000'000;
constexpr unsigned kTrackChannel = 2;
constexpr unsigned kSpareChannel = 3;
constexpr uint32_t kUpdateDelay = 400;
constexpr uint32_t kDumpSamples = 4092;  // 1,023 chips at a quarter chip per sample
constexpr unsigned kDumpsRunning = 4;    // well short of LOCK_DUMPS and PULLIN_LIMIT

// BAND STREAMS
// Each band repeats the samples of one scenario, so the model knows every sample by index.
struct Band {
  mls::Scenario scenario;
  std::vector<mls::Sample> levels;
  uint64_t gap_end = 0;
  uint64_t length = 0;
  unsigned format = 0;

  mls::Sample at(uint64_t time) const { return levels[(time - gap_end) % levels.size()]; }
};

struct Expected {
  unsigned code = 0;
  unsigned channel = 0;
  uint32_t argument = 0;
};

struct Pending {
  mls::AcqJob job;
  mls::ChannelCode code;
};

class Mix {
 public:
  Mix(Harness& h, bool fast) : h_(h), fast_(fast) {}
  void run();

 private:
  void open_bands();
  void setup_channels();
  mls::AcqJob draw_job(unsigned signal);
  unsigned push(const mls::AcqJob& job);
  void load(unsigned channel, const mls::ChannelCode* code, uint64_t base, unsigned expect_reason);
  void process(const std::vector<uint64_t>& record);
  void drain();
  void check_result(const std::vector<uint64_t>& record);
  void settle(const std::string& when);
  void job_round(unsigned number, int reset_domain);
  void track_step();
  void quiet_phase();
  void refuse_fast_job();
  void overflow_ring();
  void reset_core();
  void reset_band(unsigned band);

  Harness& h_;
  bool fast_ = false;  // replica rates up to one chip per sample
  Band bands_[2];
  mls::ChannelConfig config_[4];
  mls::ChannelCode code_[4];
  Ring events_;
  std::deque<Pending> pending_;
  std::deque<Expected> loads_;
  unsigned next_id_ = 1;
  unsigned dropped_ = 0;  // load events that the model says the ring dropped
  uint32_t drops_base_ = 0;
  bool held_ = false;
  uint64_t hold_end_ = 0;
  int fe_band_ = -1;  // band reset in this round, whose front-end events are allowed
  unsigned checked_ = 0;

  // Host start and stop of the tracking channel
  enum class Track { kIdle, kStarted, kCommitted, kDone };
  Track track_ = Track::kIdle;
  uint64_t apply_ = 0;
  uint64_t stop_at_ = 0;
  uint64_t commit_at_ = 0;
  bool commit_pending_ = false;
};

void Mix::open_bands() {
  const char* names[2] = {"acq_l1c_pilot", "l2c_cl"};
  unsigned ctrl = 0;
  uint64_t longest = 0;
  for (unsigned b = 0; b < 2; b++) {
    Band& band = bands_[b];
    const std::string folder = case_folder(names[b]);
    band.scenario = mls::load_scenario(folder);
    h_.expect_eq(band.scenario.config.band, b, "scenario band");
    const unsigned width = static_cast<unsigned>(band.scenario.value("width"));
    band.format = static_cast<unsigned>(band.scenario.value("format"));
    h_.expect_eq(width, h_.build.sample_width, "scenario sample width matches the build");
    for (const auto& raw : band.scenario.samples) band.levels.push_back(mls::to_level(raw, width, band.format));

    // Repeated sample file
    std::ifstream file(folder + "/samples.bin", std::ios::binary);
    const std::vector<char> bytes((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
    h_.expect(bytes.size() == 2 * band.levels.size(), "sample file holds the scenario's samples");
    const uint64_t repeats = kStreamSamples / band.levels.size() + 1;
    band.length = repeats * band.levels.size();
    const std::string path = std::string(CASES_OUT) + "/random_mix_" + std::to_string(getpid()) + "_" +
                             std::to_string(b) + ".bin";
    {
      std::ofstream out(path, std::ios::binary);
      for (uint64_t k = 0; k < repeats; k++) out.write(bytes.data(), static_cast<std::streamsize>(bytes.size()));
    }
    h_.fe[b].load_file(path);
    std::remove(path.c_str());
    const uint64_t lead_in = 300 + h_.random() % 64;
    longest = std::max(longest, lead_in);
    h_.fe[b].set_lead_in(lead_in);
    ctrl |= (1u << b) | (band.format << (2 + b));
  }
  h_.lite_write_ok(kCtrl, ctrl);
  h_.cycles(22 * (longest + 200));
  for (unsigned b = 0; b < 2; b++) {
    h_.expect((h_.lite_read_ok(kStatus) >> b) & 1u, "band primed");
    bands_[b].gap_end = uint64_t{h_.lite_read_ok(fe_register(b, 0x14))} << 32 | h_.lite_read_ok(fe_register(b, 0x10));
    h_.expect(bands_[b].gap_end != 0, "GAP_END reports the first stream sample");
    h_.lite_write_ok(fe_register(b, 0x18), 0x7);
  }
}

// Channel 0 is the L1C pilot job channel, 1 the L2C job channel, 2 is started and stopped by the
// host on the L1 band, and 3 takes shadow sets while IDLE.
void Mix::setup_channels() {
  config_[0] = bands_[0].scenario.config;
  config_[1] = bands_[1].scenario.config;
  config_[kTrackChannel] = bands_[0].scenario.config;
  config_[kTrackChannel].sec_len = 0;
  config_[kSpareChannel] = bands_[0].scenario.config;
  for (unsigned c = 0; c < 4; c++) program_channel(h_, c, config_[c]);
  code_[0] = bands_[0].scenario.code;
  code_[kTrackChannel] = bands_[0].scenario.code;
  code_[1] = bands_[1].scenario.code;

  ring_program(h_, events_, 2, kEventRingBase, 2 + h_.random() % 4);
  drops_base_ = h_.lite_read_ok(ring_register(2, kRingDrops));
  load(0, &code_[0], kImageBase, 0);
  load(kTrackChannel, &code_[kTrackChannel], kImageBase, 0);
  std::printf("event ring of %u records\n", 1u << events_.log2_records);
}

// JOBS
mls::AcqJob Mix::draw_job(unsigned signal) {
  const unsigned band = signal == 0 ? 0 : 1;
  const Band& stream = bands_[band];
  const double period = signal == 0 ? stream.scenario.config.code_len : 2.0 * stream.scenario.config.code_len;
  mls::AcqJob job;
  job.id = next_id_++ & 0xFFu;
  job.channel = band;
  job.band = band;
  job.signal = signal;
  job.half_bin = h_.random() % 4 == 0;
  job.cap_shift = h_.random() % 5;
  // Fewer samples than points is the fill case of the grid. Without fast_ the replica has at
  // least two samples per chip, with it up to the limit of 3/4 chip per sample.
  const bool fill = signal == 0 && h_.random() % 4 == 0;
  const uint32_t least = static_cast<uint32_t>(fast_ ? std::ceil(period * 4 / 3) : 2 * period);
  if (fill && fast_) {
    job.dwell = 600 + h_.random() % 400;
    job.code_rate = 0xB0000000u + static_cast<uint32_t>(h_.random() % 0x10000001u);
  } else if (fill) {
    job.dwell = 600 + h_.random() % 400;
    job.code_rate = 0x40000000u + static_cast<uint32_t>(h_.random() % 0x40000000u);
  } else {
    job.dwell = least + h_.random() % 2400;
    job.code_rate = static_cast<uint32_t>(std::llround(period / job.dwell * 4294967296.0));
  }
  job.step = mls::grid_step(h_.build.fft_points, job.dwell);
  const double offset = (static_cast<int>(h_.random() % 5) - 2 + (h_.random() % 100) / 100.0) / job.dwell;
  const double centre = stream.scenario.value("doppler_cycles_per_sample") + offset;
  job.carr_word = static_cast<uint32_t>(static_cast<int64_t>(std::llround(centre * 4294967296.0)));
  job.bin_count = 1 + h_.random() % 4;
  job.bin_first = -static_cast<int>(job.bin_count / 2) - static_cast<int>(h_.random() % 2);
  job.thr_floor = 0x0400 + h_.random() % 0x0C00;
  job.thr_second = 0x0100 + h_.random() % 0x0200;
  job.window = 1 + h_.random() % 16;
  if (signal == 2) job.cl_chip = static_cast<uint32_t>(h_.random() % stream.scenario.config.cl_len);
  return job;
}

unsigned Mix::push(const mls::AcqJob& job) {
  const auto words = job.words();
  for (unsigned k = 0; k < 8; k++) h_.lite_write_ok(static_cast<uint16_t>(kJobWord + 4 * k), words[k]);
  if (job.signal == 2) h_.lite_write_ok(kJobWord8, job.cl_chip);
  const unsigned resp = h_.lite_write(kJobPush, 1);
  h_.expect(resp == 0 || resp == 2, "JOB_PUSH answers OKAY or SLVERR");
  if (resp == 0) pending_.push_back(Pending{job, code_[job.channel]});
  return resp;
}

// CODE LOADS
// A reason of 0 expects the load to be accepted.
void Mix::load(unsigned channel, const mls::ChannelCode* code, uint64_t base, unsigned expect_reason) {
  if (code) write_image(h_, base, *code);
  const uint32_t status = start_load(h_, base, primary_words(h_), channel);
  const std::string what = "load into channel " + std::to_string(channel);
  if (expect_reason == 0) {
    h_.expect_eq(status & 0xEu, 0x2u, what + ": LOAD_STATUS done");
    loads_.push_back(Expected{kEventLoadDone, channel, primary_words(h_)});
  } else {
    h_.expect_eq(status & 0xEu, 0x8u, what + ": LOAD_STATUS refused");
    h_.expect((h_.lite_read_ok(kErrStatus) >> 2) & 1u, what + ": ERR_STATUS load refused");
    h_.lite_write_ok(kErrStatus, 0x4);
    loads_.push_back(Expected{kEventLoadRefused, channel, expect_reason});
  }
}

// EVENTS
void Mix::process(const std::vector<uint64_t>& record) {
  const unsigned code = (record[0] >> 16) & 0xFFu;
  const unsigned channel = (record[0] >> 8) & 0xFFu;
  const uint32_t argument = static_cast<uint32_t>(record[2]);
  if (code == kEventAcqResult) {
    check_result(record);
    return;
  }
  if (code == kEventLoadDone || code == kEventLoadRefused) {
    // Load events of the drop buffer may be missing only where the ring had no room.
    while (!loads_.empty()) {
      const Expected head = loads_.front();
      loads_.pop_front();
      const bool same = head.code == code && head.argument == argument &&
                        (head.argument == 3 || head.channel == channel);
      if (same) return;
      dropped_++;
    }
    h_.expect(false, "load event 0x" + std::to_string(code) + " of channel " + std::to_string(channel) +
                         " argument " + std::to_string(argument) + " matches a load of the test");
  }
  if ((code == 0x0E || code == 0x0F) && fe_band_ >= 0 && argument == static_cast<unsigned>(fe_band_)) return;
  char text[96];
  std::snprintf(text, sizeof(text), "unexpected event 0x%02x channel %u argument %u at T %llu", code, channel, argument,
                static_cast<unsigned long long>(record[1]));
  h_.expect(false, text);
}

void Mix::drain() {
  if (held_ && h_.now() < hold_end_) return;
  if (held_) std::printf("event ring released at cycle %llu\n", static_cast<unsigned long long>(h_.now()));
  held_ = false;
  for (auto& record : ring_drain(h_, events_)) process(record);
}

void Mix::check_result(const std::vector<uint64_t>& record) {
  h_.expect(!pending_.empty(), "EV_ACQ_RESULT of an accepted job");
  const Pending entry = pending_.front();
  pending_.pop_front();
  const mls::AcqJob& job = entry.job;
  h_.expect_eq((record[0] >> 24) & 0xFFu, job.id, "results in push order");
  const Band& band = bands_[job.band];
  const uint64_t start = record.at(1);
  h_.expect(start >= band.gap_end && start + job.dwell <= band.gap_end + band.length, "capture inside the stream");
  std::vector<mls::Sample> dwell;
  for (uint32_t n = 0; n < job.dwell; n++) dwell.push_back(band.at(start + n));
  const mls::AcqRun run =
      mls::run_job(dwell, nullptr, job, config_[job.channel], entry.code, kTmboc, kHalfBin, h_.build.fft_points, start);
  const auto expected = run.result.record();
  bool same = true;
  for (unsigned beat = 0; beat < 16; beat++) same = same && record[beat] == expected[beat];
  if (!same) {
    std::array<uint64_t, 16> seen{};
    std::copy(record.begin(), record.begin() + 16, seen.begin());
    std::printf("job %u signal %u band %u dwell %u bins %d+%u cap_shift %u half_bin %d window %u\n", job.id,
                job.signal, job.band, job.dwell, job.bin_first, job.bin_count, job.cap_shift, job.half_bin, job.window);
    std::printf("seen:\n%s", mls::describe_record(seen).c_str());
    std::printf("expected:\n%s", mls::describe_record(expected).c_str());

    // Nearby captures and the other half-bin setting, to tell a misplaced capture from a wrong result
    for (int shift = -6; shift <= 6; shift++) {
      for (int half = 0; half < 2; half++) {
        mls::AcqJob other = job;
        other.half_bin = half != 0;
        std::vector<mls::Sample> moved;
        for (uint32_t n = 0; n < job.dwell; n++) moved.push_back(band.at(start + shift + n));
        const auto record_other = mls::run_job(moved, nullptr, other, config_[job.channel], entry.code, kTmboc,
                                               kHalfBin, h_.build.fft_points, start).result.record();
        if (std::equal(record_other.begin() + 2, record_other.end(), record.begin() + 2)) {
          std::printf("the model matches with the capture %d samples later and half_bin %d\n", shift, half);
        }
      }
    }
  }
  std::printf("job %u signal %u dwell %u rate 0x%08x bins %d+%u cap_shift %u half_bin %d window %u: %s\n", job.id,
              job.signal, job.dwell, job.code_rate, job.bin_first, job.bin_count, job.cap_shift, job.half_bin, job.window,
              same ? "equal" : "differs");
  h_.expect(same, "job " + std::to_string(job.id) + " result equals the model's EV_ACQ_RESULT");
  checked_++;
}

// Every load event that the ring did not write is counted in DROPS.
void Mix::settle(const std::string& when) {
  h_.cycles(4000);
  drain();
  dropped_ += static_cast<unsigned>(loads_.size());
  loads_.clear();
  const uint32_t drops = h_.lite_read_ok(ring_register(2, kRingDrops)) - drops_base_;
  h_.expect_eq(drops, dropped_, "event ring DROPS " + when + " equal to the load events not written");
}

// HOST START, COMMIT AND STOP OF THE TRACKING CHANNEL
void Mix::track_step() {
  const uint16_t state = channel_register(kTrackChannel, kChannelState);
  const uint64_t time = h_.read_time();
  if (track_ == Track::kIdle) {
    const uint32_t words[] = {static_cast<uint32_t>(std::llround(
                                  bands_[0].scenario.value("doppler_cycles_per_sample") * 4294967296.0)),
                              0x40000000u, static_cast<uint32_t>(h_.random() % config_[kTrackChannel].code_len),
                              static_cast<uint32_t>(h_.random()), static_cast<uint32_t>(h_.random() % 0x10000),
                              static_cast<uint32_t>(h_.random())};
    for (unsigned k = 0; k < 6; k++) {
      h_.lite_write_ok(channel_register(kTrackChannel, static_cast<uint16_t>(kStartCarrRate + 4 * k)), words[k]);
    }
    const uint64_t before = h_.read_time();
    h_.lite_write_ok(channel_register(kTrackChannel, kChannelCmd), 2);
    h_.expect_eq(h_.lite_read_ok(state), 0, "STATE reads IDLE until the start applies");
    apply_ = before + kUpdateDelay;
    commit_at_ = apply_ + 20 + h_.random() % kDumpSamples;
    stop_at_ = apply_ + (kDumpsRunning - 1) * kDumpSamples + h_.random() % kDumpSamples;
    track_ = Track::kStarted;
    std::printf("channel %u started near T %llu\n", kTrackChannel, static_cast<unsigned long long>(before));
    return;
  }
  if (track_ == Track::kDone) return;
  if (time < apply_ + 40) return;
  h_.expect_eq(h_.lite_read_ok(state), 1, "a started channel in PULL_IN");
  if (h_.random() % 2) load(kTrackChannel, nullptr, kOtherImage, 1);
  if (track_ == Track::kStarted && time >= commit_at_) {
    // Shadow set at a random point between dumps
    mls::ChannelConfig& config = config_[kTrackChannel];
    config.arm_s1 = 1 + h_.random() % 8;
    config.arm_s2 = config.arm_s1 + 1 + h_.random() % 8;
    const uint32_t cfg = config.signal | config.band << 1 | config.arm_s1 << 2 | config.arm_s2 << 6;
    h_.lite_write_ok(channel_register(kTrackChannel, 0x00), cfg);
    h_.lite_write_ok(channel_register(kTrackChannel, kCommit), 1);
    commit_at_ = h_.read_time();
    commit_pending_ = true;
    track_ = Track::kCommitted;
    std::printf("shadow set committed near T %llu\n", static_cast<unsigned long long>(commit_at_));
    return;
  }
  if (commit_pending_) {
    const uint32_t commit = h_.lite_read_ok(channel_register(kTrackChannel, kCommit));
    if (commit == 0) {
      commit_pending_ = false;
    } else {
      h_.expect(h_.read_time() < commit_at_ + 2 * kDumpSamples + 200, "committed set applies at the next dump");
    }
  }
  if (track_ == Track::kCommitted && !commit_pending_ && time >= stop_at_) {
    h_.lite_write_ok(channel_register(kTrackChannel, kChannelCmd), 1);
    uint32_t seen = 1;
    for (unsigned k = 0; k < 16 && seen != 0; k++) seen = h_.lite_read_ok(state);
    h_.expect_eq(seen, 0, "a stopped channel is IDLE");
    track_ = Track::kDone;
    load(kTrackChannel, &code_[kTrackChannel], kImageBase, 0);
    std::printf("channel %u stopped near T %llu\n", kTrackChannel, static_cast<unsigned long long>(h_.read_time()));
  }
}

// ROUNDS
void Mix::job_round(unsigned number, int reset_domain) {
  const unsigned quiet_band = reset_domain >= 1 ? static_cast<unsigned>(reset_domain - 1) : 2;
  const bool fill = reset_domain >= 0 || h_.random() % 2 != 0;
  const unsigned count = fill ? 9 : 2 + h_.random() % 6;
  std::printf("round %u: %u jobs%s\n", number, count, fill ? " driving the queue to full" : "");

  // Pushes, with a load into the pilot channel after each of its pushes
  unsigned refused = 0;
  for (unsigned k = 0; k < count + 4 && (k < count || (fill && refused == 0)); k++) {
    unsigned signal = h_.random() % 3;
    if (quiet_band == 0) signal = 1 + h_.random() % 2;
    if (quiet_band == 1) signal = 0;
    const mls::AcqJob job = draw_job(signal);
    const unsigned resp = push(job);
    if (resp != 0) {
      refused++;
      next_id_--;
      const uint32_t queued = h_.lite_read_ok(kJobStatus) & 0xFu;
      h_.expect(queued == 8 || queued == 7, "a refused push finds the queue full");
      std::printf("push %u refused with %u jobs queued after it\n", k, queued);
      break;
    }
    if (job.channel == 0 && h_.random() % 3 == 0) load(0, nullptr, kOtherImage, 2);
  }
  if (fill) h_.expect(refused == 1, "a queue driven to full refuses a push");

  // Ring held for a while. Not in a reset round, whose front-end events would compete for room.
  if (reset_domain < 0 && h_.random() % 2) {
    held_ = true;
    hold_end_ = h_.now() + h_.random() % 400'000;
    std::printf("event ring held until cycle %llu\n", static_cast<unsigned long long>(hold_end_));
  }
  const bool track = reset_domain < 0 && track_ == Track::kIdle && h_.random() % 2;
  if (track) track_step();
  const uint64_t reset_at = h_.now() + 10'000 + h_.random() % 150'000;
  bool reset_done = false;

  const uint64_t deadline = h_.now() + 40'000'000;
  while (!pending_.empty() || (track && track_ != Track::kDone) || (reset_domain >= 0 && !reset_done)) {
    h_.expect(h_.now() < deadline, "round ends before the deadline");
    h_.cycles(2000 + h_.random() % 4000);
    drain();
    if (track) track_step();
    if (reset_domain >= 0 && !reset_done && h_.now() >= reset_at) {
      reset_done = true;
      if (reset_domain == 0) {
        reset_core();
        return;
      }
      reset_band(static_cast<unsigned>(reset_domain - 1));
    }
    if (!held_ && h_.random() % 8 == 0) load(h_.build.channels + h_.random() % (32 - h_.build.channels), nullptr,
                                              kOtherImage, 3);
  }
  held_ = false;
  settle("after round " + std::to_string(number));
  h_.expect_eq(h_.lite_read_ok(kJobStatus), 0, "queue empty and no job running after the round");
  check_reads_against_model(h_);
}

// Accepted and refused loads with no job queued, and a shadow set of an IDLE channel.
void Mix::quiet_phase() {
  if (h_.random() % 2) {
    for (auto& bit : code_[0].pilot) bit = h_.random() & 1u;
    load(0, &code_[0], kImageBase, 0);
    std::printf("new pilot code loaded into channel 0\n");
  }
  if (h_.random() % 2) {
    mls::ChannelConfig& config = config_[kSpareChannel];
    config.arm_s1 = h_.random() % 16;
    config.arm_s2 = h_.random() % 32;
    config.cm_taps = static_cast<uint32_t>(h_.random());
    config.cm_init = static_cast<uint32_t>(h_.random());
    program_channel(h_, kSpareChannel, config);
  }
  if (h_.random() % 2) overflow_ring();
  settle("after the quiet phase");
}

// The host holds the ring while more load events arrive than it has room for.
void Mix::overflow_ring() {
  drain();
  const uint32_t size = 1u << events_.log2_records;
  const uint32_t issued = h_.lite_read_ok(ring_register(2, kRingIssueIndex));
  const uint32_t room = size - (issued - events_.read);
  const uint32_t drops_before = h_.lite_read_ok(ring_register(2, kRingDrops));
  const unsigned count = room + 1 + h_.random() % 3;
  for (unsigned k = 0; k < count; k++) load(h_.build.channels + h_.random() % (32 - h_.build.channels), nullptr,
                                            kOtherImage, 3);
  h_.cycles(2000);
  h_.expect_eq(h_.lite_read_ok(ring_register(2, kRingWriteIndex)) - events_.read, room, "held ring filled to its room");
  h_.expect_eq(h_.lite_read_ok(ring_register(2, kRingDrops)) - drops_before, count - room,
               "held ring drops the load events beyond its room");
  std::printf("held ring: %u load events, room %u\n", count, room);
}

// DOMAIN RESETS
void Mix::reset_core() {
  const unsigned length = 2 + h_.random() % 30;
  std::printf("core reset for %u cycles with %zu jobs pending\n", length, pending_.size());
  const LiteResult first = h_.core_reset_then_read(length, kId);
  h_.expect_eq(first.resp, 0, "access in the first cycle after the core reset is OKAY");
  h_.expect_eq(first.data, 0x4D4C5331u, "access in the first cycle after the core reset reads ID");
  h_.expect_eq(h_.lite_read_ok(kJobStatus), 0, "job queue cleared by the core reset");
  h_.expect_eq(h_.lite_read_ok(kCtrl), 0, "CTRL cleared by the core reset");
  check_reads_against_model(h_);
  pending_.clear();
}

void Mix::reset_band(unsigned band) {
  const unsigned samples = 8 + h_.random() % 60;
  std::printf("band %u sample-domain reset for %u samples with %zu jobs pending\n", band, samples, pending_.size());
  fe_band_ = static_cast<int>(band);
  h_.set_fe_reset(band, true);
  h_.cycles(22 * samples);
  h_.set_fe_reset(band, false);
  const LiteResult first = h_.lite_read(kStatus);
  h_.expect_eq(first.resp, 0, "access right after the band reset is OKAY");
  h_.cycles(22 * 300);
  const uint32_t status = h_.lite_read_ok(kStatus);
  h_.expect((status >> band) & 1u, "band primed again after its reset");
  h_.expect(!((status >> (2 + band)) & 1u), "band no longer down after its reset");
  h_.expect((h_.lite_read_ok(fe_register(band, 0x18)) >> 2) & 1u, "FAULT band down of the reset band");
  h_.expect_eq(h_.lite_read_ok(fe_register(1 - band, 0x18)), 0, "FAULT of the other band clean");
  h_.expect((h_.lite_read_ok(kErrStatus) >> 7) & 1u, "ERR_STATUS band down");
}

// A job above the replica rate limit is refused like a push to a full queue, and nothing is
// queued.
void Mix::refuse_fast_job() {
  mls::AcqJob job = draw_job(1 + h_.random() % 2);
  next_id_--;
  job.code_rate = 0xC0000001u + static_cast<uint32_t>(h_.random() % 0x3FFFFFFFu);
  const auto words = job.words();
  for (unsigned k = 0; k < 8; k++) h_.lite_write_ok(static_cast<uint16_t>(kJobWord + 4 * k), words[k]);
  h_.expect_eq(h_.lite_write(kJobPush, 1), 2, "a push above the replica rate limit answers SLVERR");
  h_.expect_eq(h_.lite_read_ok(kJobStatus), 0, "nothing queued by the refused push");
  std::printf("push at code_rate 0x%08x refused\n", job.code_rate);
}

void Mix::run() {
  open_bands();
  setup_channels();
  if (fast_) refuse_fast_job();
  const unsigned rounds = 1;
  for (unsigned r = 0; r < rounds; r++) {
    job_round(r, -1);
    quiet_phase();
  }
  const int domain = static_cast<int>(h_.random() % 3);
  job_round(rounds, domain);
  std::printf("%u results equal to the model's, reset of %s\n", checked_,
              domain == 0 ? "the core" : domain == 1 ? "the L1 sample domain" : "the L2 sample domain");
}

void test_random_mix(Harness& h) {
  Mix mix(h, false);
  mix.run();
}

void test_random_mix_fast(Harness& h) {
  Mix mix(h, true);
  mix.run();
}

TestRegistrar random_mix("random_mix", test_random_mix);
TestRegistrar random_mix_fast("random_mix_fast", test_random_mix_fast);

}  // namespace

}  // namespace tb
