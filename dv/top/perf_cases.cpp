#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

#include "smn_cases.h"
#include "smn_dump.h"
#include "smn_fault_env.h"

namespace smn {
namespace {

using namespace fault;

constexpr unsigned kPerfK = 1024;
constexpr unsigned kPerfN = 512;
constexpr uint32_t kPerfX = 0x40000;  // group 2
constexpr uint32_t kPerfY = 0x60000;  // group 3
constexpr double kBusyTarget = 0.85;

struct BlockArrival {
  uint64_t first = 0;
  uint64_t last = 0;
};

// first and last read beat of every weight block of a GEMM
std::vector<BlockArrival> block_arrivals(Env& env, const PlacedGemm& placed, unsigned blocks) {
  uint64_t bytes = block_bytes(env.build, placed.gemm.k);
  std::vector<BlockArrival> arrivals;
  for (unsigned b = 0; b < blocks; ++b) {
    uint64_t low = placed.weight_addr + b * bytes;
    std::vector<uint64_t> beats = env.mem.beat_cycles(low, low + bytes);
    BlockArrival arrival;
    if (!beats.empty()) {
      arrival.first = *std::min_element(beats.begin(), beats.end());
      arrival.last = *std::max_element(beats.begin(), beats.end());
    }
    arrivals.push_back(arrival);
  }
  return arrivals;
}

// One GEMM of K 1,024 and N 512 over rows tokens per job, one job for each
// sub-stage size, on the memory of the target layer. The busy target holds
// for the best size, or for every size with each_size.
void perf_tokens(Env& env, unsigned rows, const std::vector<unsigned>& stage_sizes, bool each_size) {
  bring_up(env);
  slow_memory(env);
  env.mem.log_beats(true);
  Layout layout;
  const unsigned blocks = kPerfN / env.build.num_pe;
  const uint64_t half = 64ull * env.build.spad_depth;
  double best = 0.0;
  unsigned best_size = 0;
  unsigned counter = 0;

  for (size_t i = 0; i < stage_sizes.size(); ++i) {
    unsigned size = stage_sizes[i];
    if (!env.report().check(size * static_cast<uint64_t>(weight_payload_bytes(env.build, kPerfK)) <= half,
                            "%u blocks of K %u do not fit a weight half", size, kPerfK)) {
      return;
    }

    // LOAD X, GEMM, STORE Y, END
    GemmCase c = random_gemm(env.random(), rows, kPerfK, kPerfN, false, false);
    c.factor = 100;
    c.shift = 16;
    c.blocks_per_stage = size;
    std::vector<Instr> program;
    PlacedGemm placed = place_gemm_at(env.build, env.both, layout.inputs, layout.weights, layout.outputs, c,
                                      SpadPlace{kPerfX, 0, kPerfY}, program);
    placed.fields.rows = rows;
    for (auto& instr : program) {
      if ((instr.word[0] & 0xff) == kOpGemm) instr = instr_gemm(placed.fields);
    }
    program.push_back(instr_end());
    queue_program(env, layout, 0x3c000 + static_cast<uint32_t>(i), rows, program);

    // ARRAY_BUSY counts the cycles in which a real row entered the array and
    // GEMM_CYCLES those in which a GEMM step was in progress. The job holds
    // one GEMM, so the counters' increments over the job are that GEMM's.
    uint32_t busy = env.read(kRegArrayBusy);
    uint32_t gemm = env.read(kRegGemmCycles);
    uint32_t active = env.read(kRegJobCycles);
    size_t reads_before = env.mem.read_addresses.size();
    size_t writes_before = env.writes.size();
    env.ring_doorbell();
    if (!env.wait_idle(400000)) return;
    busy = env.read(kRegArrayBusy) - busy;
    gemm = env.read(kRegGemmCycles) - gemm;
    active = env.read(kRegJobCycles) - active;

    env.run_model();
    const JobResult& result = env.results.back();
    env.report().check_eq(result.status, kStatusOk, "job status");
    env.report().check_eq(busy, result.array_rows, "ARRAY_BUSY against the model's real rows");
    env.report().check(busy <= gemm && gemm <= active, "ARRAY_BUSY %u, GEMM_CYCLES %u, JOB_CYCLES %u out of order", busy,
                       gemm, active);

    // The GEMM lies between the job's first read and the first write
    // address of Y on the port, so GEMM_CYCLES cannot be larger.
    uint64_t first_read = 0;
    if (reads_before < env.mem.read_addresses.size()) first_read = env.mem.read_addresses[reads_before].presented;
    uint64_t y_write = 0;
    for (size_t w = writes_before; w < env.writes.size() && !y_write; ++w) {
      const WriteAddress& write = env.writes[w];
      if (write.address >= placed.y_mem && write.address < placed.y_mem + y_bytes(placed)) y_write = write.presented;
    }
    env.report().check(first_read && y_write > first_read && gemm <= y_write - first_read,
                       "GEMM_CYCLES %u beyond the %" PRIu64 " cycles from the job's first read to the first write of Y",
                       gemm, y_write - first_read);

    // weight blocks as they arrived on the port
    std::vector<BlockArrival> arrivals = block_arrivals(env, placed, blocks);
    uint64_t gap_min = ~0ull, gap_max = 0, span_max = 0;
    for (unsigned b = 0; b < blocks; ++b) {
      span_max = std::max(span_max, arrivals[b].last - arrivals[b].first + 1);
      if (b == 0) continue;
      uint64_t gap = arrivals[b].last - arrivals[b - 1].last;
      gap_min = std::min(gap_min, gap);
      gap_max = std::max(gap_max, gap);
    }
    uint64_t weight_beats = blocks * block_bytes(env.build, kPerfK) / kBeatBytes;
    uint64_t weight_span = arrivals.back().last - arrivals.front().first + 1;

    double fraction = gemm ? static_cast<double>(busy) / gemm : 0.0;
    std::printf("L %u, blocks per sub-stage %u: ARRAY_BUSY %u, GEMM_CYCLES %u, JOB_CYCLES %u, busy %.1f%%\n", rows, size,
                busy, gemm, active, 100.0 * fraction);
    std::printf("  weights: %" PRIu64 " beats in %" PRIu64 " cycles (%.3f a cycle), blocks %" PRIu64
                " to %" PRIu64 " cycles apart, each over at most %" PRIu64 " cycles\n",
                weight_beats, weight_span, static_cast<double>(weight_beats) / weight_span, gap_min, gap_max, span_max);
    if (each_size) {
      env.report().check(fraction >= kBusyTarget,
                         "L %u, blocks per sub-stage %u: array busy %.1f%% of GEMM cycles, below the %.0f%% target", rows,
                         size, 100.0 * fraction, 100.0 * kBusyTarget);
    }
    if (fraction > best) {
      best = fraction;
      best_size = size;
    }

    finish(env);
    std::string path = "gemm_" + std::to_string(counter++) + ".txt";
    std::vector<int8_t> y = read_rows(env, placed.y_mem, rows, kPerfN, placed.y_pitch_mem);
    env.report().check(dump_gemm(path, placed.gemm, gelu_table(), y), "%s written", path.c_str());
  }

  std::printf("L %u: best busy %.1f%% with blocks per sub-stage %u (target %.0f%%)\n", rows, 100.0 * best, best_size,
              100.0 * kBusyTarget);
  env.report().check(best >= kBusyTarget, "L %u: array busy at most %.1f%% of GEMM cycles, below the %.0f%% target", rows,
                     100.0 * best, 100.0 * kBusyTarget);
}

void test_perf_tokens16(Env& env) { perf_tokens(env, 16, {1, 2, 4, 7}, false); }

void test_perf_tokens32(Env& env) { perf_tokens(env, 32, {1, 2}, true); }

const CaseEntry kPerfTokens16("perf_tokens16", test_perf_tokens16);
const CaseEntry kPerfTokens32("perf_tokens32", test_perf_tokens32);

}  // namespace
}  // namespace smn
