#pragma once

#include <cstdint>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

namespace lbn {

// one request of a trace in dv/tests/cases; masks are per beat, 1 writes the byte
struct TraceRequest {
  bool write = false;
  uint32_t line = 0;
  uint64_t mask[2] = {~0ull, ~0ull};
  // from the last "C <n>" line, -1 before any
  int channel = -1;
  // set by a test, not read from the file
  bool critical = false;
};

// Reads "R <line>" and "W <line> [<mask1> <mask0>]" lines, hex fields, and
// "C <n>" lines that start the stream of channel n, with comments after '#'.
// An unreadable file or line leaves error set.
inline std::vector<TraceRequest> load_trace(const std::string& path, std::string& error) {
  std::vector<TraceRequest> out;
  std::ifstream file(path);
  if (!file) {
    error = "cannot open trace " + path;
    return out;
  }
  std::string text;
  int number = 0;
  int channel = -1;
  while (std::getline(file, text)) {
    ++number;
    size_t hash = text.find('#');
    if (hash != std::string::npos) text.resize(hash);
    std::istringstream fields(text);
    std::string op;
    if (!(fields >> op)) continue;
    if (op == "C") {
      std::string number_text;
      std::string extra;
      fields >> number_text >> extra;
      if (number_text.empty() || !extra.empty() || number_text.find_first_not_of("0123456789") != std::string::npos) {
        error = path + ":" + std::to_string(number) + ": cannot read \"" + text + "\"";
        return {};
      }
      channel = std::atoi(number_text.c_str());
      continue;
    }
    std::string addr;
    std::string mask1;
    std::string mask0;
    fields >> addr >> mask1 >> mask0;
    TraceRequest request;
    request.write = op == "W";
    request.channel = channel;
    if ((op != "R" && op != "W") || addr.empty() || (request.write && !mask1.empty() && mask0.empty())) {
      error = path + ":" + std::to_string(number) + ": cannot read \"" + text + "\"";
      return {};
    }
    request.line = static_cast<uint32_t>(std::strtoul(addr.c_str(), nullptr, 16)) & ((1u << 21) - 1);
    if (request.write && !mask1.empty()) {
      request.mask[1] = std::strtoull(mask1.c_str(), nullptr, 16);
      request.mask[0] = std::strtoull(mask0.c_str(), nullptr, 16);
    }
    out.push_back(request);
  }
  if (out.empty()) error = "trace " + path + " holds no request";
  return out;
}

}  // namespace lbn
