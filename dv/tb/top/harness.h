#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <utility>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vmls_gnss.h"
#include "mls_model.h"
#include "verilated.h"

namespace tb {

// A failed check ends the test.
struct Failure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// FRONT-END DRIVER
struct FeSample {
  uint8_t i = 0;
  uint8_t q = 0;
  bool valid = false;
  bool stopped = false;  // the clock does not rise for this sample
  bool reset = false;    // the sample domain is held in reset for this period
  unsigned period = 22;  // core cycles of this sample period
};

// A rising edge of a sample clock and the offered sample that it takes.
struct FeEdge {
  uint64_t cycle = 0;
  uint64_t offered = 0;
  uint64_t half = 0;  // half core cycles, core edge e at 2e
};

// A stretch of sample periods, counted in stream samples after the lead-in.
struct FeStretch {
  uint64_t first = 0;
  uint64_t count = 0;
};

class FeDriver {
 public:
  void load_file(const std::string& path);
  void set_lead_in(uint64_t count) { lead_in_ = count; }
  void set_random(bool on, unsigned width) {
    random_ = on;
    width_ = width;
  }
  void add_stop(uint64_t first, uint64_t count) { stops_.push_back(FeStretch{first, count}); }
  void add_reset(uint64_t first, uint64_t count) { resets_.push_back(FeStretch{first, count}); }
  void add_period(uint64_t first, uint64_t count, unsigned cycles);
  FeSample next(std::mt19937_64& random);
  const std::vector<FeSample>& stream() const { return stream_; }
  uint64_t offered() const { return offered_; }
  uint64_t lead_in() const { return lead_in_; }

 private:
  static bool inside(const std::vector<FeStretch>& stretches, uint64_t index);

  std::vector<FeSample> stream_;
  std::vector<FeStretch> stops_;
  std::vector<FeStretch> resets_;
  std::vector<std::pair<FeStretch, unsigned>> periods_;
  uint64_t lead_in_ = 0;
  uint64_t offered_ = 0;
  bool random_ = false;
  unsigned width_ = 4;
};

// AXI4 HOST MEMORY
class HostMemory {
 public:
  uint64_t read64(uint64_t address) const;
  void write64(uint64_t address, uint64_t data, uint8_t strobe);
  unsigned response(uint64_t address) const;
  std::set<uint64_t> error_beats;   // beat addresses that answer SLVERR
  std::set<uint64_t> decode_beats;  // beat addresses that answer DECERR
  std::map<uint64_t, uint64_t> held_beats;  // beat address and the first cycle it is offered in, once
  std::map<uint64_t, uint64_t> words;
};

struct Burst {
  unsigned id = 0;
  uint64_t address = 0;
  unsigned beats = 0;
  unsigned done = 0;
  unsigned error = 0;  // BRESP of the first beat that answers an error
  uint64_t ready_cycle = 0;
};

// AXI4-LITE RESULT
struct LiteResult {
  uint32_t data = 0;
  unsigned resp = 0;
};

class Harness {
 public:
  Harness(const mls::Build& build, uint64_t seed, int argc, char** argv);
  ~Harness();

  // Clocking
  void cycle();
  void cycles(uint64_t count);
  void core_reset(unsigned length);
  LiteResult core_reset_then_read(unsigned length, uint16_t address);
  void set_fe_reset(unsigned band, bool asserted);
  uint64_t now() const { return cycle_; }
  uint64_t frame_zero() const { return frame_zero_; }
  uint64_t time_of_edge(uint64_t edge) const { return (edge - frame_zero_) / 22; }
  const std::vector<FeEdge>& fe_edges(unsigned band) const { return edges_[band]; }
  void record_fe_edges(unsigned band, bool on) { record_edges_[band] = on; }
  bool irq() const { return top_->o_irq; }
  unsigned outstanding_writes() const { return outstanding_writes_; }
  unsigned outstanding_reads() const { return outstanding_reads_; }
  void set_watchdog(uint64_t limit) { watchdog_ = limit; }

  // Host register accesses, blocking
  LiteResult lite_read(uint16_t address);
  unsigned lite_write(uint16_t address, uint32_t data, unsigned strobe = 0xF);
  void lite_write_ok(uint16_t address, uint32_t data);
  uint64_t write_at_time(uint64_t time, uint16_t address, uint32_t data);
  uint64_t write_at_edge(uint64_t edge, uint16_t address, uint32_t data, bool prompt = false);
  uint64_t last_start_edge() const { return start_edge_; }
  uint32_t lite_read_ok(uint16_t address);
  uint64_t read_time();

  // Checks
  void expect(bool condition, const std::string& what);
  void expect_eq(uint64_t seen, uint64_t expected, const std::string& what);

  mls::Build build;
  std::mt19937_64 random;
  FeDriver fe[2];
  HostMemory memory;
  std::vector<std::pair<uint64_t, uint64_t>> read_beats;  // address and core cycle of every read beat taken
  mls::RegModel regs;

 private:
  void half_step(bool core_edge_high);
  void load_sample(unsigned band);
  void drive_lite();
  void axi_slave_before();
  void axi_slave_after();
  void check_protocol();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmls_gnss> top_;
  uint64_t cycle_ = 0;
  uint64_t half_ = 0;
  uint64_t watchdog_ = 50'000'000;
  uint64_t cycle_limit_ = UINT64_MAX;  // DV_CYCLE_LIMIT, for the profile-training run of a build
  uint64_t frame_zero_ = 0;
  unsigned phase_[2] = {0, 0};
  unsigned position_[2] = {0, 0};
  unsigned length_[2] = {44, 44};
  bool fe_reset_[2] = {false, false};
  bool held_reset_[2] = {false, false};
  bool record_edges_[2] = {false, false};
  std::vector<FeEdge> edges_[2];
  bool skipped_[2] = {false, false};
  bool stopped_[2] = {false, false};

  // Lite driver state
  enum class LiteKind { kNone, kRead, kWrite };
  LiteKind lite_kind_ = LiteKind::kNone;
  uint16_t lite_address_ = 0;
  uint32_t lite_data_ = 0;
  unsigned lite_strobe_ = 0xF;
  uint64_t aw_at_ = 0;
  uint64_t w_at_ = 0;
  bool aw_done_ = false;
  bool w_done_ = false;
  bool lite_done_ = false;
  bool prompt_ = false;  // the write response is taken as soon as it is offered
  LiteResult lite_result_;
  uint64_t start_edge_ = 0;
  bool fire_aw_ = false;
  bool fire_w_ = false;
  bool fire_b_ = false;
  bool fire_ar_ = false;
  bool fire_r_ = false;

  // Master-side state
  std::deque<Burst> writes_;
  std::deque<Burst> write_responses_;
  std::deque<Burst> reads_;
  bool fire_maw_ = false;
  bool fire_mw_ = false;
  bool fire_mb_ = false;
  bool fire_mar_ = false;
  bool fire_mr_ = false;
  unsigned outstanding_writes_ = 0;
  unsigned outstanding_reads_ = 0;

  // Protocol watch
  bool last_bvalid_ = false;
  bool last_rvalid_ = false;
  uint32_t last_rdata_ = 0;
  bool last_mawvalid_ = false;
  uint64_t last_mawaddr_ = 0;
  bool last_marvalid_ = false;
  uint64_t last_maraddr_ = 0;
};

}  // namespace tb
