#pragma once

#include <map>
#include <string>
#include <vector>

#include "mls_model.h"

namespace mls {

struct RawSample {
  uint8_t i = 0;
  uint8_t q = 0;
  bool valid = false;
  bool stopped = false;
};

struct Scenario {
  std::vector<RawSample> samples;
  ChannelCode code;
  ChannelConfig config;
  std::map<std::string, double> truth;

  double value(const std::string& name) const;
};

// Throws std::runtime_error when a file is missing or malformed.
Scenario load_scenario(const std::string& folder);
std::vector<RawSample> load_samples(const std::string& path);
Sample to_level(const RawSample& raw, unsigned width, unsigned format);

}  // namespace mls
