#pragma once

#include <cstdint>
#include <sstream>
#include <string>

namespace rmr {

// First failure of the run. Later failures are usually consequences of the
// first, so only the first one is kept.
class Report {
 public:
  void fail(uint64_t cycle, const std::string& message) {
    if (failed_) return;
    failed_ = true;
    std::ostringstream text;
    text << "cycle " << cycle << ": " << message;
    message_ = text.str();
  }

  bool failed() const { return failed_; }
  const std::string& message() const { return message_; }

 private:
  bool failed_ = false;
  std::string message_;
};

}  // namespace rmr
