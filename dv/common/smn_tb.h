#ifndef SMN_TB_H
#define SMN_TB_H

#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>

namespace smn {

// plusargs
inline uint64_t plusarg_u64(VerilatedContext* context, const char* key, uint64_t fallback) {
  std::string head = std::string(key) + "=";
  const char* match = context->commandArgsPlusMatch(head.c_str());
  if (!match || match[0] == '\0') return fallback;
  return std::strtoull(match + 1 + head.size(), nullptr, 0);
}

inline std::string plusarg_str(VerilatedContext* context, const char* key, const char* fallback) {
  std::string head = std::string(key) + "=";
  const char* match = context->commandArgsPlusMatch(head.c_str());
  if (!match || match[0] == '\0') return fallback;
  return std::string(match + 1 + head.size());
}

// The run's outcome. The first failure is kept as the reason, and the last
// line printed is "PASS <name>" or "FAIL <name>: <reason>".
class Report {
 public:
  Report(VerilatedContext* context, const char* name)
      : context_(context),
        name_(plusarg_str(context, "test", name)),
        seed_(plusarg_u64(context, "seed", 1)) {
    context_->fatalOnError(false);
  }

  const std::string& name() const { return name_; }
  uint64_t seed() const { return seed_; }
  bool ok() const { return failures_ == 0; }
  unsigned failures() const { return failures_; }
  uint64_t checks() const { return checks_; }

  void fail(const char* format, ...) {
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    if (failures_ == 0) reason_ = text;
    if (failures_ < kPrintLimit) std::printf("error: %s\n", text);
    ++failures_;
  }

  bool check(bool condition, const char* format, ...) {
    ++checks_;
    if (condition) return true;
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    fail("%s", text);
    return false;
  }

  bool check_eq(uint64_t got, uint64_t want, const char* what) {
    return check(got == want, "%s: got 0x%" PRIx64 ", expected 0x%" PRIx64, what, got, want);
  }

  // a run that checked nothing has not passed
  int finish() {
    if (ok() && checks_ == 0) fail("no check was made");
    if (ok() && context_->gotError()) fail("the design reported an error");
#if VM_COVERAGE
    context_->coveragep()->write("coverage.dat");
#endif
    std::fflush(stderr);
    if (ok()) {
      std::printf("PASS %s\n", name_.c_str());
    } else {
      std::printf("FAIL %s: %s\n", name_.c_str(), reason_.c_str());
    }
    std::fflush(stdout);
    return ok() ? 0 : 1;
  }

 private:
  static constexpr unsigned kPrintLimit = 20;
  VerilatedContext* context_;
  std::string name_;
  uint64_t seed_;
  std::string reason_;
  unsigned failures_ = 0;
  uint64_t checks_ = 0;
};

// Clock, reset and cycle watchdog of a design with ports clk and rst_n.
// Inputs are changed between calls to tick(), which makes one rising edge.
template <class Dut>
class Bench {
 public:
  Bench(VerilatedContext* context, Dut* dut, Report* report, uint64_t default_limit)
      : context_(context),
        dut_(dut),
        report_(report),
        limit_(plusarg_u64(context, "max_cycles", default_limit)) {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
  }

  uint64_t cycle() const { return cycle_; }

  void tick() {
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
    if (!error_seen_ && context_->gotError()) {
      error_seen_ = true;
      report_->fail("assertion or $error at cycle %" PRIu64, cycle_);
    }
    if (!expired_ && cycle_ >= limit_) {
      expired_ = true;
      report_->fail("watchdog: %" PRIu64 " cycles passed", cycle_);
    }
  }

  void reset(unsigned cycles) {
    dut_->rst_n = 0;
    for (unsigned i = 0; i < cycles; ++i) tick();
    dut_->rst_n = 1;
  }

  // false once the watchdog fired, an assertion failed or $finish ran
  bool running() const { return !expired_ && !error_seen_ && !context_->gotFinish(); }

  // waits up to max_cycles for done(), failing the run on a time-out
  template <class Condition>
  bool wait_for(Condition done, uint64_t max_cycles, const char* what) {
    for (uint64_t i = 0; i < max_cycles && running(); ++i) {
      if (done()) return true;
      tick();
    }
    if (done()) return true;
    if (running()) report_->fail("%s: not within %" PRIu64 " cycles", what, max_cycles);
    return false;
  }

 private:
  VerilatedContext* context_;
  Dut* dut_;
  Report* report_;
  uint64_t limit_;
  uint64_t cycle_ = 0;
  bool expired_ = false;
  bool error_seen_ = false;
};

// xorshift64*, so every harness draws the same numbers on every host
class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed ? seed : 0x9e3779b97f4a7c15ull) {}

  uint64_t next() {
    state_ ^= state_ >> 12;
    state_ ^= state_ << 25;
    state_ ^= state_ >> 27;
    return state_ * 0x2545f4914f6cdd1dull;
  }

  uint32_t below(uint32_t bound) { return bound ? static_cast<uint32_t>(next() % bound) : 0; }
  bool chance(unsigned percent) { return below(100) < percent; }

 private:
  uint64_t state_;
};

}  // namespace smn

#endif
