#include <algorithm>
#include <cmath>
#include <cstdio>
#include <sstream>

#include "mls_model.h"

namespace mls {

namespace {

constexpr double kPi = 3.14159265358979323846;

int round_away(double value) {
  return static_cast<int>(value < 0 ? -std::floor(-value + 0.5) : std::floor(value + 0.5));
}

int log2_exact(unsigned value) {
  int bits = 0;
  while ((1u << bits) < value) bits++;
  return bits;
}

struct Wide {
  int64_t i = 0;
  int64_t q = 0;
};

int bit_length128(unsigned __int128 value) {
  int bits = 0;
  while (value != 0) {
    value >>= 1;
    bits++;
  }
  return bits;
}

// Sign of a * 2^ea - b * 2^eb.
int compare_scaled(unsigned __int128 a, int ea, unsigned __int128 b, int eb) {
  if (a == 0 || b == 0) return (a > b) - (a < b);
  int shift = ea - eb;
  if (shift >= 0) {
    if (bit_length128(a) + shift > 127) return 1;
    unsigned __int128 left = a << shift;
    return (left > b) - (left < b);
  }
  shift = -shift;
  if (bit_length128(b) + shift > 127) return -1;
  unsigned __int128 right = b << shift;
  return (a > right) - (a < right);
}

// Round half to even, then clamp to 8 bits and count the clamp.
int round_component(int64_t product, int shift, uint64_t& saturated) {
  const int drop = 14 + shift;
  const int64_t rounded = (product + (int64_t{1} << (drop - 1)) - 1 + ((product >> drop) & 1)) >> drop;
  const int clamped = sat8(rounded);
  if (clamped != rounded) saturated++;
  return clamped;
}

Word output_word(const Wide& value, const Twiddle& w, int shift, uint64_t& saturated) {
  const int64_t re = value.i * w.re - value.q * w.im;
  const int64_t im = value.i * w.im + value.q * w.re;
  return Word{round_component(re, shift, saturated), round_component(im, shift, saturated)};
}

Twiddle twiddle_power(unsigned length, unsigned k) { return twiddle(k * (65536u / length)); }

// One pass over the whole buffer; radix 2 on one block or radix 4 on blocks of size length.
std::vector<Word> run_pass(const std::vector<Wide>& x, unsigned radix, unsigned length, int shift,
                           uint64_t& saturated) {
  const unsigned points = static_cast<unsigned>(x.size());
  const Twiddle unity{16384, 0};
  std::vector<Word> y(points);
  if (radix == 2) {
    const unsigned half = points / 2;
    for (unsigned k = 0; k < half; k++) {
      const Wide& a = x[k];
      const Wide& b = x[k + half];
      y[k] = output_word(Wide{a.i + b.i, a.q + b.q}, unity, shift, saturated);
      y[k + half] = output_word(Wide{a.i - b.i, a.q - b.q}, twiddle_power(points, k), shift, saturated);
    }
    return y;
  }
  const unsigned quarter = length / 4;
  for (unsigned base = 0; base < points; base += length) {
    for (unsigned k = 0; k < quarter; k++) {
      const Wide& a0 = x[base + k];
      const Wide& a1 = x[base + k + quarter];
      const Wide& a2 = x[base + k + 2 * quarter];
      const Wide& a3 = x[base + k + 3 * quarter];
      Wide v0{a0.i + a1.i + a2.i + a3.i, a0.q + a1.q + a2.q + a3.q};
      Wide v1{a0.i + a1.q - a2.i - a3.q, a0.q - a1.i - a2.q + a3.i};
      Wide v2{a0.i - a1.i + a2.i - a3.i, a0.q - a1.q + a2.q - a3.q};
      Wide v3{a0.i - a1.q - a2.i + a3.q, a0.q + a1.i - a2.q - a3.i};
      y[base + k] = output_word(v0, unity, shift, saturated);
      y[base + k + quarter] = output_word(v1, twiddle_power(length, k), shift, saturated);
      y[base + k + 2 * quarter] = output_word(v2, twiddle_power(length, 2 * k), shift, saturated);
      y[base + k + 3 * quarter] = output_word(v3, twiddle_power(length, 3 * k), shift, saturated);
    }
  }
  return y;
}

// Bit length of the largest |I| + |Q| of a buffer.
int word_bits(const std::vector<Word>& words) {
  int largest = 0;
  for (const Word& w : words) largest = std::max(largest, std::abs(w.i) + std::abs(w.q));
  return bit_length(static_cast<uint64_t>(largest));
}

uint64_t energy(const std::vector<Word>& words) {
  uint64_t sum = 0;
  for (const Word& w : words) sum += static_cast<uint64_t>(w.i * w.i + w.q * w.q);
  return sum;
}

std::vector<Wide> widen(const std::vector<Word>& words) {
  std::vector<Wide> wide(words.size());
  for (size_t k = 0; k < words.size(); k++) wide[k] = Wide{words[k].i, words[k].q};
  return wide;
}

// Pass plan: radix and block size of every pass in order.
std::vector<std::pair<unsigned, unsigned>> pass_plan(unsigned points) {
  std::vector<std::pair<unsigned, unsigned>> plan;
  unsigned length = points;
  if (log2_exact(points) % 2 == 1) {
    plan.emplace_back(2, points);
    length = points / 2;
  }
  for (; length >= 4; length /= 4) plan.emplace_back(4, length);
  return plan;
}

int pass_shift(int bits, unsigned radix) {
  const int growth = radix == 4 ? 2 : 1;
  return std::max(0, bits + growth - 7);
}

int first_inverse_shift(uint64_t energy_x, uint64_t energy_r, unsigned log2_points) {
  const int sum = bit_length(energy_x) + bit_length(energy_r) + 1 - 2 * static_cast<int>(log2_points) - 8;
  return std::max(0, sum >= 0 ? sum / 2 : -((1 - sum) / 2));
}

uint64_t grid_step64(unsigned points, uint32_t dwell) {
  const unsigned __int128 numerator = static_cast<unsigned __int128>(points) << 32;
  return static_cast<uint64_t>((numerator + dwell - 1) / dwell);
}

// Fill case: the sample whose span holds the start of each point, the last sample to the end.
std::vector<uint32_t> grid_owner(unsigned points, uint32_t dwell) {
  const uint64_t step = grid_step64(points, dwell);
  std::vector<uint32_t> owner(points);
  for (unsigned p = 0; p < points; p++) {
    const unsigned __int128 start = static_cast<unsigned __int128>(p) << 32;
    const uint64_t n = static_cast<uint64_t>(start / step);
    owner[p] = static_cast<uint32_t>(std::min<uint64_t>(n, dwell - 1));
  }
  return owner;
}

template <typename Value>
std::vector<Wide> grid_map(unsigned points, uint32_t dwell, Value value_of) {
  std::vector<Wide> sums(points);
  const uint64_t step = grid_step64(points, dwell);
  if (points <= dwell) {
    for (uint32_t n = 0; n < dwell; n++) {
      uint64_t point = (static_cast<unsigned __int128>(n) * step) >> 32;
      Wide v = value_of(n);
      if (point < points) {
        sums[point].i += v.i;
        sums[point].q += v.q;
      }
    }
    return sums;
  }
  std::vector<uint32_t> owner = grid_owner(points, dwell);
  std::vector<Wide> values(dwell);
  for (uint32_t n = 0; n < dwell; n++) values[n] = value_of(n);
  for (unsigned p = 0; p < points; p++) sums[p] = values[owner[p]];
  return sums;
}

}  // namespace

// SAMPLE LEVELS
int code_to_level(unsigned code, unsigned width, unsigned format) {
  const unsigned mask = (1u << width) - 1;
  code &= mask;
  if (format == 0) return 2 * static_cast<int>(code) - static_cast<int>(mask);
  const int magnitude = static_cast<int>(code & (mask >> 1));
  const int level = 2 * magnitude + 1;
  return (code >> (width - 1)) & 1 ? -level : level;
}

bool is_saturated(const Sample& sample, unsigned width) {
  const int largest = (1 << width) - 1;
  return !sample.bad && (std::abs(sample.i) == largest || std::abs(sample.q) == largest);
}

// CARRIER TABLE
Carrier carrier_entry(uint32_t phase) {
  const unsigned k = phase >> 27;
  const double angle = 2.0 * kPi * (k + 0.5) / 32.0;
  return Carrier{round_away(15.0 * std::cos(angle)), round_away(15.0 * std::sin(angle))};
}

void wipe(const Sample& sample, uint32_t phase, int64_t& out_i, int64_t& out_q) {
  const Carrier table = carrier_entry(phase);
  out_i = int64_t{sample.i} * table.c + int64_t{sample.q} * table.s;
  out_q = int64_t{sample.q} * table.c - int64_t{sample.i} * table.s;
}

// PROGRAMMABLE LFSR
void Lfsr::reset() {
  state = init;
  count = 0;
}

void Lfsr::step() {
  state = (state >> 1) ^ ((state & 1u) ? taps : 0u);
  count++;
  if (length != 0 && count == length) reset();
}

std::vector<uint8_t> lfsr_sequence(uint32_t taps, uint32_t init, uint32_t length, size_t chips) {
  Lfsr lfsr;
  lfsr.taps = taps;
  lfsr.init = init;
  lfsr.length = length;
  lfsr.reset();
  std::vector<uint8_t> bits(chips);
  for (size_t k = 0; k < chips; k++) {
    bits[k] = static_cast<uint8_t>(lfsr.chip());
    lfsr.step();
  }
  return bits;
}

// JOB DESCRIPTOR
std::array<uint32_t, 8> AcqJob::words() const {
  std::array<uint32_t, 8> w{};
  w[0] = (id & 0xFFu) | (channel & 0x1Fu) << 8 | (band & 1u) << 13 | (signal & 3u) << 14 |
         uint32_t{half_bin} << 16 | uint32_t{reuse} << 17 | uint32_t{confirm} << 18 |
         (cap_shift & 7u) << 19;
  w[1] = carr_word;
  w[2] = code_rate;
  w[3] = dwell;
  w[4] = static_cast<uint32_t>(step);
  w[5] = (bin_count & 0x1FFu) | (static_cast<uint32_t>(bin_first) & 0xFFu) << 16 |
         static_cast<uint32_t>((step >> 32) & 0xFFu) << 24;
  w[6] = (thr_floor & 0xFFFFu) | (thr_second & 0xFFFFu) << 16;
  w[7] = (window & 0xFFFFu) | (confirm_m & 0xFu) << 16 | (confirm_n & 0xFu) << 20 |
         (confirm_thr & 0xFFu) << 24;
  return w;
}

AcqJob AcqJob::from_words(const std::array<uint32_t, 8>& w) {
  AcqJob job;
  job.id = w[0] & 0xFFu;
  job.channel = (w[0] >> 8) & 0x1Fu;
  job.band = (w[0] >> 13) & 1u;
  job.signal = (w[0] >> 14) & 3u;
  job.half_bin = (w[0] >> 16) & 1u;
  job.reuse = (w[0] >> 17) & 1u;
  job.confirm = (w[0] >> 18) & 1u;
  job.cap_shift = (w[0] >> 19) & 7u;
  job.carr_word = w[1];
  job.code_rate = w[2];
  job.dwell = w[3];
  job.step = uint64_t{w[5] >> 24} << 32 | w[4];
  job.bin_count = w[5] & 0x1FFu;
  job.bin_first = static_cast<int8_t>((w[5] >> 16) & 0xFFu);
  job.thr_floor = w[6] & 0xFFFFu;
  job.thr_second = w[6] >> 16;
  job.window = w[7] & 0xFFFFu;
  job.confirm_m = (w[7] >> 16) & 0xFu;
  job.confirm_n = (w[7] >> 20) & 0xFu;
  job.confirm_thr = w[7] >> 24;
  return job;
}

uint64_t grid_step(unsigned points, uint32_t dwell) { return grid_step64(points, dwell); }

unsigned __int128 code_point_phase(unsigned job_signal, unsigned code_point, unsigned code_len, unsigned points) {
  if (job_signal != kJobE1c) {
    const unsigned chips = job_signal == 0 ? code_len : 2 * code_len;
    return (static_cast<unsigned __int128>(code_point) * chips << 32) / points;
  }
  const unsigned __int128 phase = (static_cast<unsigned __int128>(code_point) * (2 * code_len) << 32) / points;
  return phase % (static_cast<unsigned __int128>(code_len) << 32);
}

// ARITHMETIC HELPERS
int bit_length(uint64_t value) {
  int bits = 0;
  while (value != 0) {
    value >>= 1;
    bits++;
  }
  return bits;
}

int sat8(int64_t value) { return static_cast<int>(std::clamp<int64_t>(value, -128, 127)); }

int64_t round_shift(int64_t value, unsigned shift) {
  if (shift == 0) return value;
  return (value + (int64_t{1} << (shift - 1))) >> shift;
}

// CAPTURE
Buffer capture(const std::vector<Sample>& samples, const AcqJob& job, uint32_t half_bin_word,
               unsigned points, bool& bad) {
  const uint32_t frequency = job.carr_word + (job.half_bin ? half_bin_word : 0u);
  std::vector<Wide> mixed(job.dwell);
  uint32_t phase = 0;
  bad = false;
  for (uint32_t n = 0; n < job.dwell; n++) {
    const Sample& sample = samples.at(n);
    bad = bad || sample.bad;
    Sample level = sample;
    if (sample.bad) level.i = level.q = 0;
    wipe(level, phase, mixed[n].i, mixed[n].q);
    phase += frequency;
  }
  std::vector<Wide> sums = grid_map(points, job.dwell, [&](uint32_t n) { return mixed[n]; });
  Buffer buffer;
  buffer.words.resize(points);
  for (unsigned p = 0; p < points; p++) {
    buffer.words[p].i = sat8(round_shift(sums[p].i, job.cap_shift));
    buffer.words[p].q = sat8(round_shift(sums[p].q, job.cap_shift));
  }
  return buffer;
}

// REPLICA
Buffer replica(const AcqJob& job, const ChannelConfig& config, const ChannelCode& code,
               uint64_t tmboc_mask, unsigned points) {
  const bool composite = job.signal == 1 || job.signal == 2;
  const uint32_t length = composite ? 2 * config.code_len : config.code_len;
  std::vector<uint8_t> cm;
  std::vector<uint8_t> cl;
  if (job.signal == 1) cm = lfsr_sequence(config.cm_taps, config.cm_init, config.code_len, config.code_len);
  if (job.signal == 2) cl = lfsr_sequence(config.cl_taps, config.cl_init, config.cl_len, config.cl_len);

  // The CL generator runs on across the composite wrap, so the wraps count in its position.
  std::vector<Wide> values(job.dwell);
  uint32_t chip = 0;
  uint32_t frac = 0;
  uint64_t wraps = 0;
  for (uint32_t n = 0; n < job.dwell; n++) {
    int value = 0;
    if (job.signal == 0) {
      const int bit = code.pilot.at(chip) ? -1 : 1;
      int subcarrier = frac < 0x80000000u ? 1 : -1;
      if ((tmboc_mask >> (chip % 33)) & 1u) {
        const uint32_t twelfths = ((frac >> 16) * 12u) >> 16;
        subcarrier = (twelfths % 2 == 0) ? 1 : -1;
      }
      value = bit * subcarrier;
    } else if (job.signal == 1) {
      value = (chip % 2 == 0) ? (cm.at(chip / 2) ? -1 : 1) : 0;
    } else if (job.signal == kJobE1c) {
      if (wraps == 0) value = (code.pilot.at(chip) ? -1 : 1) * (frac < 0x80000000u ? 1 : -1);
    } else if (n < job.dwell / 2 && chip % 2 == 1) {
      const uint64_t position = job.cl_chip + wraps * config.code_len + (chip - 1) / 2;
      value = cl.at(position % config.cl_len) ? -1 : 1;
    }
    values[n] = Wide{value, 0};
    const uint64_t next = uint64_t{frac} + job.code_rate;
    frac = static_cast<uint32_t>(next);
    if (next >> 32) {
      chip++;
      if (chip == length) {
        chip = 0;
        wraps++;
      }
    }
  }
  std::vector<Wide> sums = grid_map(points, job.dwell, [&](uint32_t n) { return values[n]; });
  const int scale = replica_scale(job.dwell, points);
  Buffer buffer;
  buffer.words.resize(points);
  // A negative scale shifts right and rounds down, so no word needs a clamp
  for (unsigned p = 0; p < points; p++) {
    const int64_t sum = sums[p].i;
    buffer.words[p] = Word{static_cast<int>(scale >= 0 ? sum * (int64_t{1} << scale) : sum >> -scale), 0};
  }
  return buffer;
}

int replica_scale(uint32_t dwell, unsigned points) {
  const uint64_t most = (uint64_t{dwell} + points - 1) / points;
  return 7 - bit_length(most);
}

// TWIDDLES
Twiddle twiddle(unsigned e) {
  const unsigned a = (e >> 8) & 0xFFu;
  const unsigned b = e & 0xFFu;
  const int coarse_re = round_away(16384.0 * std::cos(2.0 * kPi * a / 256.0));
  const int coarse_im = round_away(-16384.0 * std::sin(2.0 * kPi * a / 256.0));
  const int fine_re = round_away(16384.0 * std::cos(2.0 * kPi * b / 65536.0));
  const int fine_im = round_away(-16384.0 * std::sin(2.0 * kPi * b / 65536.0));
  const int64_t re = int64_t{coarse_re} * fine_re - int64_t{coarse_im} * fine_im;
  const int64_t im = int64_t{coarse_re} * fine_im + int64_t{coarse_im} * fine_re;
  return Twiddle{static_cast<int>((re + 8192) >> 14), static_cast<int>((im + 8192) >> 14)};
}

// TRANSFORMS
void fft_forward(Buffer& buffer, uint64_t* saturated) {
  const unsigned points = static_cast<unsigned>(buffer.words.size());
  uint64_t count = 0;
  for (const auto& [radix, length] : pass_plan(points)) {
    const int shift = pass_shift(word_bits(buffer.words), radix);
    buffer.words = run_pass(widen(buffer.words), radix, length, shift, count);
    buffer.exponent += shift;
  }
  if (saturated != nullptr) *saturated += count;
}

unsigned digit_reverse(unsigned position, unsigned log2_points) {
  unsigned frequency = 0;
  unsigned digits = log2_points;
  unsigned low = position;
  unsigned top = 0;
  if (log2_points % 2 == 1) {
    top = (position >> (log2_points - 1)) & 1u;
    low = position & ((1u << (log2_points - 1)) - 1u);
    digits = log2_points - 1;
  }
  for (unsigned d = 0; d < digits; d += 2) {
    frequency = (frequency << 2) | (low & 3u);
    low >>= 2;
  }
  if (log2_points % 2 == 1) frequency = (frequency << 1) | top;
  return frequency;
}

BinOutput inverse_bin(const Buffer& spectrum, const Buffer& replica_spectrum, int bin, uint64_t* saturated) {
  const unsigned points = static_cast<unsigned>(spectrum.words.size());
  const unsigned log2_points = static_cast<unsigned>(log2_exact(points));

  // Both spectra sit in digit-reversed order, Z is indexed by frequency.
  std::vector<unsigned> position(points);
  for (unsigned p = 0; p < points; p++) position[digit_reverse(p, log2_points)] = p;
  std::vector<Wide> z(points);
  for (unsigned k = 0; k < points; k++) {
    const int64_t rotated = (static_cast<int64_t>(k) + bin) % static_cast<int64_t>(points);
    const Word& x = spectrum.words[position[(rotated + points) % points]];
    const Word& r = replica_spectrum.words[position[k]];
    z[k] = Wide{int64_t{x.i} * r.i + int64_t{x.q} * r.q, int64_t{x.i} * r.q - int64_t{x.q} * r.i};
  }
  const auto plan = pass_plan(points);
  uint64_t count = 0;
  int shift = first_inverse_shift(energy(spectrum.words), energy(replica_spectrum.words), log2_points);
  std::vector<Word> words = run_pass(z, plan[0].first, plan[0].second, shift, count);
  BinOutput output;
  output.exponent = spectrum.exponent + replica_spectrum.exponent + shift;
  for (size_t pass = 1; pass < plan.size(); pass++) {
    shift = pass_shift(word_bits(words), plan[pass].first);
    words = run_pass(widen(words), plan[pass].first, plan[pass].second, shift, count);
    output.exponent += shift;
  }
  output.last_pass = std::move(words);
  if (saturated != nullptr) *saturated += count;
  return output;
}

// PEAK SEARCH
int compare_power(uint64_t a, int ea, uint64_t b, int eb) { return compare_scaled(a, ea, b, eb); }

PeakSearch::PeakSearch(unsigned points, unsigned window, bool half_lags)
    : points_(points), window_(window), span_(half_lags ? points / 2 : points) {}

bool PeakSearch::within(unsigned a, unsigned b) const {
  const unsigned distance = a > b ? a - b : b - a;
  return std::min(distance, span_ - distance) < window_;
}

void PeakSearch::bin_start(int bin, int block_exponent) {
  bin_ = bin;
  block_exponent_ = block_exponent;
  bin_sum_ = 0;
  if (first_bin_) reference_ = block_exponent;
  first_bin_ = false;
}

void PeakSearch::offer(std::vector<Entry>& list, const Entry& entry) {
  auto greater = [](const Entry& a, const Entry& b) {
    return compare_power(a.power, a.exponent, b.power, b.exponent) > 0;
  };
  bool near = false;
  bool beats_all = true;
  for (const Entry& old : list) {
    if (within(old.lag, entry.lag)) {
      near = true;
      beats_all = beats_all && greater(entry, old);
    }
  }
  if (near) {
    if (!beats_all) return;
    list.erase(std::remove_if(list.begin(), list.end(),
                              [&](const Entry& old) { return within(old.lag, entry.lag); }),
               list.end());
  } else if (list.size() == 8) {
    if (!greater(entry, list.back())) return;
    list.pop_back();
  }
  auto place = std::find_if(list.begin(), list.end(), [&](const Entry& old) { return greater(entry, old); });
  list.insert(place, entry);
}

void PeakSearch::point(unsigned list, unsigned lag, const Word& word) {
  if (lag >= span_) return;
  const uint32_t power = static_cast<uint32_t>(word.i * word.i + word.q * word.q);
  bin_sum_ += power;
  offer(lists_[list], Entry{power, 2 * block_exponent_, lag, bin_});
}

void PeakSearch::bin_end() {
  const int shift = 2 * (block_exponent_ - reference_);
  uint64_t aligned = 0;
  bool overflow = false;
  if (shift >= 0) {
    if (bin_sum_ != 0 && bit_length(bin_sum_) + shift > 64) {
      overflow = true;
    } else {
      aligned = bin_sum_ << shift;
    }
  } else {
    aligned = -shift >= 64 ? 0 : bin_sum_ >> -shift;
  }
  if (overflow || floor_sum_ + aligned < floor_sum_) {
    floor_sum_ = UINT64_MAX;
  } else {
    floor_sum_ += aligned;
  }
}

std::vector<Entry> PeakSearch::merge() const {
  std::vector<Entry> all;
  for (const auto& list : lists_) all.insert(all.end(), list.begin(), list.end());
  std::stable_sort(all.begin(), all.end(), [](const Entry& a, const Entry& b) {
    return compare_power(a.power, a.exponent, b.power, b.exponent) > 0;
  });
  std::vector<Entry> kept;
  for (const Entry& entry : all) {
    if (kept.size() == 8) break;
    bool clear = std::none_of(kept.begin(), kept.end(), [&](const Entry& old) { return within(old.lag, entry.lag); });
    if (clear) kept.push_back(entry);
  }
  return kept;
}

// RESULT RECORD
std::array<uint64_t, 16> AcqResult::record() const {
  std::array<uint64_t, 16> beats{};
  beats[0] = 0x03u | uint64_t{channel & 0xFFu} << 8 | uint64_t{0x01} << 16 | uint64_t{id & 0xFFu} << 24;
  beats[1] = start;
  beats[2] = floor_sum;
  beats[3] = static_cast<uint64_t>(floor_exponent & 0xFF) | uint64_t{capture_bad} << 8 |
             uint64_t{aborted} << 9 | uint64_t{pass_floor} << 10 | uint64_t{pass_second} << 11 |
             uint64_t{candidates.size() & 0xFu} << 12 | std::min<uint64_t>(saturated, 0xFFFFFFFFu) << 32;
  for (size_t k = 0; k < candidates.size(); k++) {
    const Entry& entry = candidates[k];
    beats[4 + k] = uint64_t{entry.power & 0xFFFFu} | uint64_t(entry.exponent & 0xFF) << 16 |
                   uint64_t(static_cast<uint8_t>(entry.bin)) << 24 | uint64_t{code_points[k] & 0xFFFFu} << 32;
  }
  return beats;
}

std::string describe_record(const std::array<uint64_t, 16>& record) {
  std::ostringstream text;
  char line[64];
  for (size_t k = 0; k < record.size(); k++) {
    std::snprintf(line, sizeof(line), "  beat %2zu %016llx\n", k, static_cast<unsigned long long>(record[k]));
    text << line;
  }
  return text.str();
}

AcqResult aborted_result(const AcqJob& job) {
  AcqResult result;
  result.id = job.id;
  result.channel = job.channel;
  result.aborted = true;
  return result;
}

// WHOLE JOB
AcqRun run_job(const std::vector<Sample>& dwell_samples, const Buffer* previous_capture,
               const AcqJob& job, const ChannelConfig& config, const ChannelCode& code,
               uint64_t tmboc_mask, uint32_t half_bin_word, unsigned points, uint64_t start) {
  AcqRun run;
  bool bad = false;
  if (job.reuse && previous_capture != nullptr) {
    run.capture = *previous_capture;
  } else {
    run.capture = capture(dwell_samples, job, half_bin_word, points, bad);
  }
  run.replica = replica(job, config, code, tmboc_mask, points);

  Buffer spectrum = run.capture;
  Buffer replica_spectrum = run.replica;
  uint64_t saturated = 0;
  fft_forward(replica_spectrum, &saturated);
  fft_forward(spectrum, job.reuse && previous_capture != nullptr ? nullptr : &saturated);

  const unsigned log2_points = static_cast<unsigned>(log2_exact(points));
  const bool e1c = job.signal == kJobE1c;
  PeakSearch search(points, job.window, e1c);
  for (unsigned b = 0; b < job.bin_count; b++) {
    const int bin = job.bin_first + static_cast<int>(b);
    BinOutput output = inverse_bin(spectrum, replica_spectrum, bin, &saturated);
    search.bin_start(bin, output.exponent);
    for (unsigned base = 0; base < points; base += 4) {
      for (unsigned list = 0; list < 4; list++) {
        search.point(list, digit_reverse(base + list, log2_points), output.last_pass[base + list]);
      }
    }
    search.bin_end();
  }

  AcqResult& result = run.result;
  result.id = job.id;
  result.channel = job.channel;
  result.start = start;
  result.capture_bad = bad;
  result.floor_sum = search.floor_sum();
  result.saturated = saturated;
  result.floor_exponent = search.floor_exponent();
  result.candidates = search.merge();
  for (const Entry& entry : result.candidates) result.code_points.push_back((points - entry.lag) % points);

  if (!result.candidates.empty()) {
    const Entry& peak = result.candidates[0];
    const unsigned searched = e1c ? points / 2 : points;
    const unsigned __int128 left = static_cast<unsigned __int128>(peak.power) * searched * job.bin_count * 256u;
    const unsigned __int128 right = static_cast<unsigned __int128>(job.thr_floor) * result.floor_sum;
    result.pass_floor = compare_scaled(left, peak.exponent - result.floor_exponent, right, 0) >= 0;
    const Entry second = result.candidates.size() > 1 ? result.candidates[1] : Entry{};
    const unsigned __int128 top = static_cast<unsigned __int128>(peak.power) * 256u;
    const unsigned __int128 bottom = static_cast<unsigned __int128>(job.thr_second) * second.power;
    result.pass_second = compare_scaled(top, peak.exponent, bottom, second.exponent) >= 0;
  }
  return run;
}

}  // namespace mls
