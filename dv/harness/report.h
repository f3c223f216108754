#pragma once

#include <cstdint>
#include <string>

namespace lbn {

class Reporter {
 public:
  virtual ~Reporter() = default;

  // a broken device or protocol rule, which fails the test
  virtual void violation(int ch, uint64_t cycle, int slot, const std::string& cmd, const std::string& rule,
                         const std::string& detail) = 0;

  // a failed check of the testbench itself (data, completion, credits)
  virtual void error(const std::string& message) = 0;

  virtual void info(const std::string& message) = 0;
  virtual bool verbose() const = 0;
};

}  // namespace lbn
