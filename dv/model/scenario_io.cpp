#include "scenario_io.h"

#include <fstream>
#include <iterator>
#include <sstream>
#include <stdexcept>

namespace mls {

namespace {

std::vector<uint8_t> bits_of(const std::string& text) {
  std::vector<uint8_t> bits;
  bits.reserve(text.size());
  for (char c : text) bits.push_back(c == '1');
  return bits;
}

}  // namespace

double Scenario::value(const std::string& name) const {
  auto found = truth.find(name);
  if (found == truth.end()) throw std::runtime_error("scenario truth has no " + name);
  return found->second;
}

std::vector<RawSample> load_samples(const std::string& path) {
  std::ifstream file(path, std::ios::binary);
  if (!file) throw std::runtime_error("cannot open " + path);
  std::vector<uint8_t> bytes((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  std::vector<RawSample> samples;
  samples.reserve(bytes.size() / 2);
  for (size_t k = 0; k + 1 < bytes.size(); k += 2) {
    samples.push_back(RawSample{static_cast<uint8_t>(bytes[k] & 0xFu), static_cast<uint8_t>(bytes[k] >> 4),
                                (bytes[k + 1] & 1u) != 0, (bytes[k + 1] & 2u) != 0});
  }
  return samples;
}

Scenario load_scenario(const std::string& folder) {
  Scenario scenario;
  scenario.samples = load_samples(folder + "/samples.bin");

  std::ifstream truth(folder + "/truth.txt");
  if (!truth) throw std::runtime_error("cannot open " + folder + "/truth.txt");
  std::string line;
  while (std::getline(truth, line)) {
    std::istringstream fields(line);
    std::string name;
    std::string text;
    fields >> name >> text;
    if (text == "True" || text == "False") {
      scenario.truth[name] = text == "True";
    } else {
      scenario.truth[name] = std::stod(text);
    }
  }

  std::ifstream codes(folder + "/codes.txt");
  if (!codes) throw std::runtime_error("cannot open " + folder + "/codes.txt");
  while (std::getline(codes, line)) {
    std::istringstream fields(line);
    std::string name;
    std::string text;
    fields >> name >> text;
    if (name == "pilot") scenario.code.pilot = bits_of(text);
    if (name == "data") scenario.code.data = bits_of(text);
    if (name == "secondary") scenario.code.secondary = bits_of(text);
  }

  ChannelConfig& config = scenario.config;
  config.signal = static_cast<unsigned>(scenario.value("signal"));
  config.band = static_cast<unsigned>(scenario.value("band"));
  config.code_len = static_cast<unsigned>(scenario.value("code_chips"));
  config.dump_chips = config.signal == 1 ? 2 * config.code_len : config.code_len;
  if (config.signal == 1) {
    config.cm_taps = static_cast<uint32_t>(scenario.value("cm_taps"));
    config.cm_init = static_cast<uint32_t>(scenario.value("cm_init"));
    config.cl_taps = static_cast<uint32_t>(scenario.value("cl_taps"));
    config.cl_init = static_cast<uint32_t>(scenario.value("cl_init"));
    config.cl_len = static_cast<uint32_t>(scenario.value("cl_len"));
  } else {
    config.sec_len = static_cast<unsigned>(scenario.code.secondary.size());
  }
  return scenario;
}

Sample to_level(const RawSample& raw, unsigned width, unsigned format) {
  if (!raw.valid) return Sample{0, 0, true};
  return Sample{code_to_level(raw.i, width, format), code_to_level(raw.q, width, format), false};
}

}  // namespace mls
