#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <utility>

#include "Vsmn_recip.h"
#include "smn_tb.h"

namespace {

using Dut = Vsmn_recip;

constexpr uint32_t kSums = 1u << 17;
constexpr unsigned kStages = 13;

// floor(2^24 / sum), and 0 for a sum of 0, as the arithmetic section gives it
uint32_t expected_recip(uint32_t sum) { return sum ? (1u << 24) / sum : 0; }

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  auto dut = std::make_unique<Dut>(context.get());
  smn::Report report(context.get(), "softmax_recip");
  smn::Bench<Dut> bench(context.get(), dut.get(), &report, 2000000);
  smn::Random rng(report.seed());

  dut->flush = 0;
  dut->in_valid = 0;
  dut->in_sum = 0;
  bench.reset(4);

  // every 17-bit sum back to back, then a second pass with gaps and a flush
  std::deque<std::pair<uint64_t, uint32_t>> pending;
  uint32_t results = 0;
  uint32_t flushed = 0;
  uint64_t issued = 0;
  uint32_t next_sum = 0;
  int pass = 0;
  bool flush_done = false;

  auto settle = [&]() {
    dut->eval();
    uint64_t now = bench.cycle();
    if (dut->out_valid) {
      if (pending.empty()) {
        report.fail("result 0x%x with no sum in flight", dut->out_recip);
      } else {
        auto [sent, sum] = pending.front();
        pending.pop_front();
        report.check(now - sent == kStages, "sum %u: result after %" PRIu64 " cycles, expected %u",
                     sum, now - sent, kStages);
        report.check(dut->out_recip == expected_recip(sum), "sum %u: recip 0x%x, expected 0x%x",
                     sum, dut->out_recip, expected_recip(sum));
        ++results;
      }
    }
  };

  while (bench.running() && pass < 2) {
    bool send = next_sum < kSums && (pass == 0 || !rng.chance(20));
    dut->in_valid = send;
    dut->in_sum = send ? next_sum : static_cast<uint32_t>(rng.next() & (kSums - 1));
    dut->flush = 0;

    // a flush in the second pass drops every sum in flight
    if (pass == 1 && next_sum == kSums / 2 && !flush_done) {
      flush_done = true;
      dut->flush = 1;
      dut->in_valid = 0;
    }
    settle();
    if (dut->flush) {
      flushed += static_cast<uint32_t>(pending.size());
      pending.clear();
    }
    if (dut->in_valid) {
      pending.emplace_back(bench.cycle(), next_sum);
      ++next_sum;
      ++issued;
    }
    bench.tick();
    if (next_sum == kSums && pending.empty()) {
      ++pass;
      next_sum = 0;
    }
  }
  dut->in_valid = 0;
  for (unsigned i = 0; i < kStages + 2 && bench.running(); ++i) {
    settle();
    bench.tick();
  }
  report.check(pending.empty(), "%zu sums without a result", pending.size());
  report.check(results + flushed == issued, "%u results and %u flushed for %" PRIu64 " sums",
               results, flushed, issued);
  report.check(flushed > 0 && results + flushed == 2 * kSums, "%u results and %u flushed", results,
               flushed);
  std::printf("%u results, %u flushed, %" PRIu64 " cycles, %" PRIu64 " checks\n", results, flushed,
              bench.cycle(), report.checks());
  dut->final();
  return report.finish();
}
