// Unit test of mls_lfsr_jump against a generator that is stepped from its initial state.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <tuple>
#include <vector>

#include "Vmls_lfsr_jump.h"
#include "verilated.h"

namespace {

constexpr uint32_t kL2cTaps = 0x0494953Cu;  // the CM and CL polynomial, Galois form
constexpr uint32_t kMaxLength = (1u << 20) - 1;
constexpr int kTagMask = 0xFF;

// REFERENCE GENERATOR
struct Generator {
  uint32_t taps;
  uint32_t init;
  uint32_t length;
  uint32_t state;
  uint32_t count;
  void step() {
    state = (state >> 1) ^ ((state & 1u) ? taps : 0u);
    if (++count == length) {
      state = init;
      count = 0;
    }
  }
};

// States at every position of one short cycle, recorded by stepping the generator.
struct Sequence {
  std::vector<uint32_t> states;
  Sequence(uint32_t taps, uint32_t init, uint32_t length) {
    Generator g{taps, init, length, init, 0};
    states.reserve(length);
    for (uint32_t n = 0; n < length; n++) {
      states.push_back(g.state);
      g.step();
    }
    if (g.state != init || g.count != 0) {
      std::printf("FAIL reference generator did not reload\n");
      std::exit(1);
    }
  }
};

struct Config {
  uint32_t taps;
  uint32_t init;
  uint32_t length;
};

bool operator<(const Config& a, const Config& b) {
  return std::tie(a.taps, a.init, a.length) < std::tie(b.taps, b.init, b.length);
}

struct Request {
  Config config;
  uint32_t base;
  int32_t delta;
  uint32_t tag;
  uint64_t accepted;
  uint32_t expect_state;
  uint32_t expect_position;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed), dut_(new Vmls_lfsr_jump) {}

  const Sequence& sequence(const Config& c) {
    auto it = cache_.find(c);
    if (it == cache_.end()) {
      if (cache_.size() > 24) cache_.clear();
      it = cache_.emplace(c, Sequence(c.taps, c.init, c.length)).first;
    }
    return it->second;
  }

  // Walk d chips along the recorded cycle from position c. A backward walk of |d| equals a
  // forward walk of K - |d|, because the sequence is a cycle of K states.
  void expect(Request& r) {
    const Sequence& s = sequence(r.config);
    uint64_t steps = r.delta >= 0 ? uint64_t(r.delta) : uint64_t(r.config.length) - uint64_t(-r.delta);
    uint64_t position = r.base;
    position += steps;
    if (position >= r.config.length) position -= r.config.length;
    if (position >= r.config.length) position -= r.config.length;
    r.expect_position = uint32_t(position);
    r.expect_state = s.states[position];
  }

  void reset() {
    dut_->i_rst_n = 0;
    dut_->i_req_valid = 0;
    for (int k = 0; k < 4; k++) tick();
    dut_->i_rst_n = 1;
    tick();
  }

  void queue(const Config& c, uint32_t base, int32_t delta) {
    Request r{c, base, delta, 0, 0, 0, 0};
    expect(r);
    pending_.push_back(r);
  }

  // Runs until every queued request is answered. valid_percent sets how often a waiting request
  // is offered.
  void drain(int valid_percent) {
    uint64_t idle = 0;
    while (!pending_.empty() || !flight_.empty()) {
      bool offer = !pending_.empty() && int(rng_() % 100) < valid_percent;
      dut_->i_clk = 0;
      if (offer) {
        Request& r = pending_.front();
        dut_->i_req_valid = 1;
        dut_->i_req_taps = r.config.taps;
        dut_->i_req_init = r.config.init;
        dut_->i_req_length = r.config.length;
        dut_->i_req_base = r.base;
        dut_->i_req_delta = uint32_t(r.delta) & 0x1FFFFFu;
        dut_->i_req_tag = next_tag_;
      } else {
        dut_->i_req_valid = 0;
        dut_->i_req_taps = rng_();
        dut_->i_req_init = rng_();
      }
      dut_->eval();
      if (offer && dut_->o_req_ready) {
        Request r = pending_.front();
        pending_.pop_front();
        r.tag = next_tag_;
        r.accepted = cycle_;
        next_tag_ = (next_tag_ + 1) & kTagMask;
        flight_.push_back(r);
        accepted_++;
      }
      if (dut_->o_rsp_valid) respond();
      tick_high();
      if (++idle > 200000) {
        std::printf("FAIL no progress with %zu requests in flight\n", flight_.size());
        failures_++;
        return;
      }
    }
  }

  void respond() {
    if (flight_.empty()) {
      std::printf("FAIL response without a request at cycle %llu\n", (unsigned long long)cycle_);
      failures_++;
      return;
    }
    Request r = flight_.front();
    flight_.pop_front();
    uint64_t latency = cycle_ - r.accepted;
    worst_ = std::max(worst_, latency);
    checks_++;
    bool ok = dut_->o_rsp_tag == r.tag && dut_->o_rsp_state == r.expect_state &&
              dut_->o_rsp_position == r.expect_position && latency <= JUMP_LATENCY_MAX;
    if (!ok) {
      failures_++;
      if (failures_ <= 10) {
        std::printf(
            "FAIL taps %08x init %08x K %u c %u d %d: state %08x position %u tag %u latency %llu, "
            "expected %08x %u tag %u\n",
            r.config.taps, r.config.init, r.config.length, r.base, r.delta, dut_->o_rsp_state,
            dut_->o_rsp_position, dut_->o_rsp_tag, (unsigned long long)latency, r.expect_state,
            r.expect_position, r.tag);
      }
    }
  }

  void tick() {
    dut_->i_clk = 0;
    dut_->eval();
    tick_high();
  }

  void tick_high() {
    dut_->i_clk = 1;
    dut_->eval();
    cycle_++;
  }

  std::mt19937& rng() { return rng_; }
  uint64_t worst() const { return worst_; }
  uint64_t checks() const { return checks_; }
  uint64_t failures() const { return failures_; }
  void finish() { dut_->final(); }

 private:
  std::mt19937 rng_;
  std::unique_ptr<Vmls_lfsr_jump> dut_;
  std::map<Config, Sequence> cache_;
  std::deque<Request> pending_;
  std::deque<Request> flight_;
  uint64_t cycle_ = 0;
  uint32_t next_tag_ = 0;
  uint64_t accepted_ = 0;
  uint64_t worst_ = 0;
  uint64_t checks_ = 0;
  uint64_t failures_ = 0;
};

// RANDOM CONFIGURATIONS
Config random_config(std::mt19937& rng) {
  Config c;
  int stages = 1 + int(rng() % 32);
  uint32_t mask = stages == 32 ? 0xFFFFFFFFu : ((1u << stages) - 1u);
  c.taps = (rng() & mask) | (1u << (stages - 1));
  c.init = rng() & mask;
  if (c.init == 0 && (rng() & 3)) c.init = 1;
  switch (rng() % 5) {
    case 0: c.length = 1 + rng() % 8; break;
    case 1: c.length = 1 + rng() % 100; break;
    case 2: c.length = 1 + rng() % 20000; break;
    case 3: c.length = kMaxLength - rng() % 4; break;
    default: c.length = 1 + rng() % kMaxLength; break;
  }
  return c;
}

uint32_t random_base(std::mt19937& rng, uint32_t length) {
  switch (rng() % 4) {
    case 0: return 0;
    case 1: return length - 1;
    case 2: return length / 2;
    default: return rng() % length;
  }
}

int32_t random_delta(std::mt19937& rng, uint32_t length) {
  int32_t limit = int32_t(length) - 1;
  int32_t d;
  switch (rng() % 5) {
    case 0: d = 0; break;
    case 1: d = (rng() & 1) ? 1 : -1; break;
    case 2: d = (rng() & 1) ? limit : -limit; break;
    case 3: d = int32_t(rng() % 64) - 32; break;
    default: d = limit == 0 ? 0 : int32_t(rng() % uint32_t(2 * limit + 1)) - limit; break;
  }
  if (d > limit) d = limit;
  if (d < -limit) d = -limit;
  return d;
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = argc > 1 ? uint32_t(std::strtoul(argv[1], nullptr, 0)) : 1;
  int rounds = argc > 2 ? std::atoi(argv[2]) : 200;
  Verilated::commandArgs(argc, argv);
  Bench bench(seed);
  std::mt19937& rng = bench.rng();
  bench.reset();

  // L2C CODES AT THEIR SHORT-CYCLE EDGES
  Config cm{kL2cTaps, 0x0111C4A7u & 0x07FFFFFFu, 10230};
  Config cl{kL2cTaps, 0x05A1B2C3u & 0x07FFFFFFu, 767250};
  for (const Config& c : {cm, cl}) {
    uint32_t last = c.length - 1;
    bench.queue(c, 0, 0);
    bench.queue(c, last, 0);
    bench.queue(c, last, 1);
    bench.queue(c, 0, -1);
    bench.queue(c, 5000, -1);
    bench.queue(c, 5000, int32_t(last));
    bench.queue(c, 0, -int32_t(last));
    bench.queue(c, last, -int32_t(last));
    bench.queue(c, c.length / 2, int32_t(c.length / 2));
    bench.queue(c, c.length / 2, -int32_t(c.length / 2) - 1);
  }
  Config lane_cm{0x80000051u, 0x123456Du, 1023};
  Config lane_cl{0xA3000061u, 0x7654327u, 3001};
  for (uint32_t c : {0u, 1u, 341u, 682u, 1022u}) {
    bench.queue(lane_cm, c, 0);
    bench.queue(lane_cl, c, 0);
  }
  bench.drain(100);
  std::printf("%s L2C edges\n", bench.failures() ? "FAIL" : "PASS");

  // RANDOM TRAFFIC
  // Each round alternates between two tap words, with an occasional third that forces a build.
  uint64_t before = bench.failures();
  for (int round = 0; round < rounds; round++) {
    Config a = random_config(rng);
    Config b = random_config(rng);
    if (rng() % 4 == 0) b.taps = a.taps;
    int burst = 1 + int(rng() % 12);
    for (int k = 0; k < burst; k++) {
      const Config& c = (rng() & 1) ? a : b;
      bench.queue(c, random_base(rng, c.length), random_delta(rng, c.length));
      if (rng() % 10 == 0) {
        Config other = random_config(rng);
        bench.queue(other, random_base(rng, other.length), random_delta(rng, other.length));
      }
    }
    bench.drain(int(rng() % 3) == 0 ? 100 : 10 + int(rng() % 90));
  }
  std::printf("%s random traffic, %d rounds\n", bench.failures() == before ? "PASS" : "FAIL",
              rounds);

  // WORST CASE
  // Four hits occupy every unit, then a request with new taps must wait for them and a build.
  before = bench.failures();
  for (int k = 0; k < 20; k++) {
    Config a = random_config(rng);
    Config b = random_config(rng);
    Config fresh = random_config(rng);
    bench.queue(a, 0, 0);
    bench.queue(b, 0, 0);
    bench.drain(100);
    for (int n = 0; n < 5; n++) bench.queue(n & 1 ? a : b, random_base(rng, a.length) % b.length, 0);
    bench.queue(fresh, random_base(rng, fresh.length), random_delta(rng, fresh.length));
    bench.queue(a, 0, 0);
    bench.queue(fresh, 0, 0);
    bench.drain(100);
  }
  std::printf("%s worst-case sequences\n", bench.failures() == before ? "PASS" : "FAIL");

  std::printf("worst latency %llu cycles, bound %d\n", (unsigned long long)bench.worst(),
              JUMP_LATENCY_MAX);
  std::printf("%llu checks, %llu passed, %llu failed\n", (unsigned long long)bench.checks(),
              (unsigned long long)(bench.checks() - bench.failures()),
              (unsigned long long)bench.failures());
  bench.finish();
  return bench.failures() == 0 ? 0 : 1;
}
