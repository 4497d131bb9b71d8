// Testbench logging and checks

#ifndef TB_CHECK_H
#define TB_CHECK_H

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <stdexcept>
#include <string>

namespace tb {

// Thrown to end a test at once
struct Fatal : std::runtime_error {
  explicit Fatal(const std::string& what) : std::runtime_error(what) {}
};

class Log {
 public:
  static Log& get() {
    static Log log;
    return log;
  }

  const uint64_t* cycle = nullptr;
  const char* test = "top";
  int errors = 0;
  int error_limit = 20;

  uint64_t now() const { return cycle ? *cycle : 0; }
};

inline std::string vformat(const char* fmt, va_list args) {
  char buf[1024];
  vsnprintf(buf, sizeof buf, fmt, args);
  return buf;
}

inline void info(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::string msg = vformat(fmt, args);
  va_end(args);
  Log& log = Log::get();
  printf("[%10llu] %s: %s\n", static_cast<unsigned long long>(log.now()), log.test, msg.c_str());
  fflush(stdout);
}

inline void error(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::string msg = vformat(fmt, args);
  va_end(args);
  Log& log = Log::get();
  printf("[%10llu] %s: ERROR %s\n", static_cast<unsigned long long>(log.now()), log.test,
         msg.c_str());
  fflush(stdout);
  if (++log.errors >= log.error_limit) throw Fatal("too many errors");
}

[[noreturn]] inline void fatal(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::string msg = vformat(fmt, args);
  va_end(args);
  throw Fatal(msg);
}

// Compare two values and count a mismatch
inline bool expect_eq(uint64_t seen, uint64_t expected, const char* what) {
  if (seen == expected) return true;
  error("%s: expected 0x%llx, seen 0x%llx", what, static_cast<unsigned long long>(expected),
        static_cast<unsigned long long>(seen));
  return false;
}

inline bool expect(bool cond, const char* fmt, ...) {
  if (cond) return true;
  va_list args;
  va_start(args, fmt);
  std::string msg = vformat(fmt, args);
  va_end(args);
  error("%s", msg.c_str());
  return false;
}

}  // namespace tb

#endif
