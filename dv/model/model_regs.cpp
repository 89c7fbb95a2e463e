#include "mls_model.h"

namespace mls {

namespace {

struct Field {
  uint16_t offset;
  uint32_t mask;
  uint32_t reset;
};

// GLOBAL READ-WRITE REGISTERS
constexpr Field kGlobalRw[] = {
    {0x010, 0x0000000Fu, 0},          {0x024, 0x0000FFFFu, 0},
    {0x030, 0xFFFFFFFFu, 400},        {0x034, 0xFFFFFFFFu, 0x20000051u},
    {0x038, 0x00000001u, 0},          {0x03C, 0xFFFFFFFFu, 13120},
    {0x040, 0xFFFFFFFFu, 0},          {0x044, 0xFFFFFFFFu, 0},
    {0x048, 0xFFFFFFFFu, 0},          {0x04C, 0x00000001u, 0},
    {0x05C, 0xFFFFFFFFu, 16400},
};

// CHANNEL READ-WRITE REGISTERS
constexpr Field kChannelRw[] = {
    {0x00, 0x000FFFFFu, 0}, {0x04, 0x00007FFFu, 0}, {0x08, 0x00007FFFu, 0}, {0x0C, 0x000007FFu, 0},
    {0x10, 0xFFFFFFFFu, 0}, {0x14, 0xFFFFFFFFu, 0}, {0x18, 0xFFFFFFFFu, 0}, {0x1C, 0xFFFFFFFFu, 0},
    {0x20, 0x000FFFFFu, 0}, {0x40, 0xFFFFFFFFu, 0}, {0x44, 0xFFFFFFFFu, 0}, {0x48, 0x00007FFFu, 0},
    {0x4C, 0xFFFFFFFFu, 0}, {0x50, 0x0000FFFFu, 0}, {0x54, 0xFFFFFFFFu, 0}, {0x58, 0x000FFFFFu, 0},
};

// FRONT-END READ-WRITE REGISTERS
constexpr Field kBandRw[] = {
    {0x20, 0x00FFFFFFu, 0}, {0x28, 0x0000003Fu, 0}, {0x38, 0x00001F01u, 0}, {0x3C, 0x0000FFFFu, 0},
};

constexpr uint16_t kGlobalRo[] = {0x000, 0x004, 0x008, 0x014, 0x018, 0x01C, 0x020, 0x028, 0x050, 0x054};
constexpr uint16_t kChannelOther[] = {0x30, 0x34, 0x38};

uint32_t strobe_mask(unsigned strobe) {
  uint32_t mask = 0;
  for (unsigned b = 0; b < 4; b++) {
    if ((strobe >> b) & 1u) mask |= 0xFFu << (8 * b);
  }
  return mask;
}

unsigned log2_of(unsigned value) {
  unsigned bits = 0;
  while ((1u << bits) < value) bits++;
  return bits;
}

}  // namespace

constexpr uint16_t kJobWord8 = 0x234;
constexpr uint32_t kMaxCodeRate = 0xC0000000u;  // 3/4 chip per sample
constexpr uint64_t kMaxStep = uint64_t{21} << 32;  // 21 points per sample

RegModel::RegModel(const Build& build) : build_(build) { reset(); }

void RegModel::reset() {
  queue_.clear();
  dma_fresh_ = true;
  staging_.fill(0);
  rw_.clear();
  for (const Field& field : kGlobalRw) rw_[field.offset] = field.reset;
  rw_[kJobWord8] = 0;
  for (unsigned c = 0; c < build_.channels; c++) {
    for (const Field& field : kChannelRw) rw_[static_cast<uint16_t>(0x1000 + 0x80 * c + field.offset)] = field.reset;
  }
  for (unsigned band = 0; band < 2; band++) {
    for (const Field& field : kBandRw) rw_[static_cast<uint16_t>(0x100 + 0x40 * band + field.offset)] = field.reset;
  }
}

uint32_t RegModel::params() const {
  return log2_of(build_.fft_points) | build_.channels << 8 | build_.sample_width << 16 | build_.acc_width << 24;
}

bool RegModel::mapped(uint16_t address) const {
  if (address & 3u) return false;
  if (address < 0x100) {
    for (const Field& field : kGlobalRw) {
      if (field.offset == address) return true;
    }
    for (uint16_t offset : kGlobalRo) {
      if (offset == address) return true;
    }
    return false;
  }
  if (address < 0x200) return address < 0x180;
  if (address < 0x300) return address <= 0x234;
  if (address < 0x400) return address < 0x360 || address <= 0x370;
  if (address >= 0x1000 && address < 0x1000 + 0x80 * build_.channels) {
    const uint16_t offset = address & 0x7Fu;
    for (const Field& field : kChannelRw) {
      if (field.offset == offset) return true;
    }
    for (uint16_t other : kChannelOther) {
      if (other == offset) return true;
    }
  }
  return false;
}

RegResult RegModel::read(uint16_t address) {
  RegResult result;
  if (address >= 0x400 && address < 0x600) {
    result.known = false;  // loop-engine and verification windows
    return result;
  }
  if (address >= 0x300 && address < 0x400) {
    result.error = !mapped(address);
    result.known = !result.error && address != 0x360 && address != 0x36C && dma_fresh_;
    return result;
  }
  if (!mapped(address)) {
    result.error = true;
    return result;
  }
  if (address == 0x000) {
    result.data = 0x4D4C5331u;
  } else if (address == 0x004) {
    result.data = params();
  } else if (address == 0x008) {
    result.data = build_.code_chips;
  } else if (address >= 0x200 && address < 0x220) {
    result.data = staging_[(address - 0x200) / 4];
  } else if (address == 0x220 || address == 0x228) {
    result.data = 0;
  } else if (auto found = rw_.find(address); found != rw_.end()) {
    result.data = found->second;
  } else if (address >= 0x1000 && (address & 0x7Fu) == 0x34) {
    result.data = 0;
  } else {
    result.known = false;  // live status and counters
  }
  return result;
}

RegResult RegModel::write(uint16_t address, uint32_t data, unsigned strobe) {
  RegResult result;
  if (address >= 0x300 && address < 0x400) dma_fresh_ = false;
  if (address >= 0x300 && address < 0x600) {
    result.known = false;
    return result;
  }
  if (!mapped(address)) {
    result.error = true;
    return result;
  }
  const uint32_t bytes = strobe_mask(strobe);
  if (address >= 0x200 && address < 0x220) {
    uint32_t& word = staging_[(address - 0x200) / 4];
    word = (word & ~bytes) | (data & bytes);
    return result;
  }
  if (address == 0x220) {
    const unsigned channel = (staging_[0] >> 8) & 0x1Fu;
    const bool e1c_on_l2 = ((staging_[0] >> 14) & 3u) == 3u && ((staging_[0] >> 13) & 1u) == 1u;
    const uint64_t step = uint64_t{staging_[5] >> 24} << 32 | staging_[4];
    if (queue_.size() >= 8 || channel >= build_.channels || staging_[2] > kMaxCodeRate || step > kMaxStep || e1c_on_l2) {
      result.error = true;
    } else {
      queue_.push_back(AcqJob::from_words(staging_));
      queue_.back().cl_chip = rw_[kJobWord8] & 0xFFFFFu;
    }
    return result;
  }
  if (address == 0x228) {
    if (data & 1u) queue_.clear();
    return result;
  }
  uint32_t mask = address == kJobWord8 ? 0xFFFFFFFFu : 0;
  for (const Field& field : kGlobalRw) {
    if (field.offset == address) mask = field.mask;
  }
  if (address >= 0x1000) {
    for (const Field& field : kChannelRw) {
      if (field.offset == (address & 0x7Fu)) mask = field.mask;
    }
  }
  if (address >= 0x100 && address < 0x180) {
    for (const Field& field : kBandRw) {
      if (field.offset == (address & 0x3Fu)) mask = field.mask;
    }
  }
  if (address >= 0x1000 && (address & 0x7Fu) == 0x00) {
    const uint32_t merged = (rw_[address] & ~(bytes & mask)) | (data & bytes & mask);
    if ((merged >> 19 & 1u) && (merged & 1u)) {
      result.error = true;  // reserved signal code 3
      return result;
    }
  }
  if (mask != 0) {
    uint32_t& word = rw_[address];
    word = (word & ~(bytes & mask)) | (data & bytes & mask);
  }
  return result;
}

void RegModel::job_taken() {
  if (!queue_.empty()) queue_.pop_front();
}

}  // namespace mls
