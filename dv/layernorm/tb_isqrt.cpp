#include <cmath>
#include <deque>
#include <memory>
#include <vector>

#include "../model/smn_arith.h"
#include "Vsmn_isqrt.h"
#include "smn_tb.h"

namespace {

using Dut = Vsmn_isqrt;

// two cycles per result bit
constexpr int kLatency = 64;
constexpr uint64_t kTagMask = (1ull << 24) - 1;
constexpr uint64_t kVarTop = (1ull << 34) - 1;

// largest V of an int8 row of 1,024 elements: half at -128, half at 127
constexpr uint64_t kVarMax = 1024ull * 1024ull * 16256ull + 1024ull * 1024ull / 4ull;

// the definition itself: largest r with r * r * V <= 2^62, zero for V == 0
uint64_t reference_root(uint64_t v) {
  if (v == 0) return 0;
  const smn::int128 limit = static_cast<smn::int128>(1) << 62;
  long double guess = std::floor(std::ldexp(1.0L, 31) / std::sqrt(static_cast<long double>(v)));
  uint64_t r = static_cast<uint64_t>(guess);
  auto fits = [&](uint64_t c) { return static_cast<smn::int128>(c) * c * v <= limit; };
  while (r > 0 && !fits(r)) --r;
  while (fits(r + 1)) ++r;
  return r;
}

struct Pending {
  uint64_t value;
  uint64_t tag;
  uint64_t cycle;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  smn::Report report(context.get(), "ln_isqrt");
  auto dut = std::make_unique<Dut>(context.get());
  smn::Bench<Dut> bench(context.get(), dut.get(), &report, 40000000);
  smn::Random rng(report.seed());

  if (reference_root(1) != (1ull << 31) || reference_root(4) != (1ull << 30) ||
      reference_root(3) != 1239850262ull) {
    report.fail("reference root is wrong on known values");
  }

  std::vector<uint64_t> values;
  for (uint64_t v = 0; v < 65536; ++v) values.push_back(v);
  for (int k = 0; k < 34; ++k) {
    uint64_t p = 1ull << k;
    for (int64_t d = -3; d <= 3; ++d) {
      int64_t v = static_cast<int64_t>(p) + d;
      if (v >= 0 && static_cast<uint64_t>(v) <= kVarTop) values.push_back(static_cast<uint64_t>(v));
    }
  }
  // squares and their neighbours, where r*r*V meets 2^62 exactly
  for (uint64_t s = 1; s < (1ull << 17); s = s * 3 + 1) {
    for (int64_t d = -1; d <= 1; ++d) values.push_back(s * s + d);
  }
  for (uint64_t d = 0; d < 4096; ++d) values.push_back(kVarMax - d);
  values.push_back(kVarMax + 1);
  for (uint64_t d = 0; d < 16; ++d) values.push_back(kVarTop - d);
  for (int i = 0; i < 1000000; ++i) {
    int bits = 1 + static_cast<int>(rng.below(34));
    values.push_back(rng.next() & ((1ull << bits) - 1));
  }

  // spot check against the model on a sample
  for (size_t i = 0; i < values.size(); i += 97) {
    report.check(smn::layernorm_rsqrt(values[i]) == reference_root(values[i]),
                 "model and reference disagree at V=%llu",
                 static_cast<unsigned long long>(values[i]));
  }

  dut->flush = 0;
  dut->in_valid = 0;
  dut->in_value = 0;
  dut->in_tag = 0;
  bench.reset(4);

  std::deque<Pending> pending;
  size_t next = 0;
  uint64_t tag = 0;
  uint64_t results = 0;
  uint64_t flushed = 0;
  bool max_seen = false;

  while (bench.running() && (next < values.size() || !pending.empty())) {
    // a flush drops everything in the pipeline
    if (next > 200000 && flushed == 0 && !pending.empty() && pending.size() > 10) {
      dut->flush = 1;
      dut->in_valid = 0;
      bench.tick();
      dut->flush = 0;
      flushed = pending.size();
      pending.clear();
      for (int i = 0; i < kLatency + 4 && bench.running(); ++i) {
        dut->eval();
        report.check(!dut->out_valid, "result after a flush");
        bench.tick();
      }
      continue;
    }

    bool send = next < values.size() && !rng.chance(10);
    dut->in_valid = send;
    if (send) {
      dut->in_value = values[next];
      dut->in_tag = tag & kTagMask;
    }
    dut->eval();

    if (dut->out_valid) {
      if (pending.empty()) {
        report.fail("result without a request at cycle %llu",
                    static_cast<unsigned long long>(bench.cycle()));
      } else {
        Pending head = pending.front();
        pending.pop_front();
        uint64_t want = reference_root(head.value);
        report.check(dut->out_tag == (head.tag & kTagMask), "tag order at V=%llu",
                     static_cast<unsigned long long>(head.value));
        report.check(bench.cycle() - head.cycle == kLatency, "latency %llu at V=%llu",
                     static_cast<unsigned long long>(bench.cycle() - head.cycle),
                     static_cast<unsigned long long>(head.value));
        report.check(dut->out_root == want, "root of V=%llu: got %llu, expected %llu",
                     static_cast<unsigned long long>(head.value),
                     static_cast<unsigned long long>(dut->out_root),
                     static_cast<unsigned long long>(want));
        if (head.value == kVarMax) max_seen = true;
        ++results;
      }
    }
    if (send) {
      pending.push_back({values[next], tag, bench.cycle()});
      ++next;
      ++tag;
    }
    bench.tick();
  }

  report.check(flushed > 0, "the flush case did not run");
  report.check(max_seen, "the largest variance was not checked");
  std::printf("isqrt: %llu results checked, %llu dropped by a flush\n",
              static_cast<unsigned long long>(results), static_cast<unsigned long long>(flushed));
  return report.finish();
}
