#include <algorithm>
#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <vector>

#include "smn_cases.h"
#include "smn_spill.h"

using namespace smn;

namespace {

struct SpillJob {
  QueuedJob job;
  LayerParams params;
  SpillPlan plan;
  std::vector<int8_t> x;
  uint64_t out_mem = 0;
  size_t instructions = 0;
  bool prefix = false;
};

const char* opcode_name(uint8_t opcode) {
  switch (opcode) {
    case kOpLoad: return "LOAD";
    case kOpStore: return "STORE";
    case kOpLoadParam: return "LOAD_PARAM";
    case kOpGemm: return "GEMM";
    case kOpQk: return "QK";
    case kOpAv: return "AV";
    case kOpSoftmax: return "SOFTMAX";
    case kOpLayernorm: return "LAYERNORM";
    case kOpEnd: return "END";
    default: return "?";
  }
}

// words 1 to 7 and the rows of each instruction, for +show_program=1
void show_program(const std::vector<Instr>& program) {
  for (size_t i = 0; i < program.size(); ++i) {
    const auto& w = program[i].word;
    std::printf("  %4zu %-10s", i, opcode_name(w[0] & 0xff));
    for (unsigned n = 1; n < 8; ++n) std::printf(" %08x", w[n]);
    std::printf(" rows %u\n", w[11] & 0x3ff);
  }
}

// Writes the layer's weights, input and chunked program. With +prefix=N
// the job ends after the first N instructions, to time a long layer on a
// short run or to find the step where a run stops.
SpillJob spill_job(Env& env, Images& images, uint32_t tag, const LayerParams& params, const SpillOptions& options) {
  SpillJob out;
  size_t prefix = plusarg_u64(env.context(), "prefix", 0);
  const LayerShape& shape = params.shape;
  out.params = params;
  LayerMemory weights = place_layer_params(env.build, env.both, images.inputs, images.weights, params);
  out.x = random_bytes(env.random(), static_cast<size_t>(shape.seq) * shape.hidden);
  uint64_t x_mem = images.inputs.take(out.x.size());
  env.poke(x_mem, out.x.data(), out.x.size());
  out.out_mem = images.outputs.take(out.x.size());
  SpillMemory spill = take_spill_memory(images.outputs, shape);

  std::vector<Instr> program;
  SpillBuilder builder(env.build, params, weights, spill, options);
  out.plan = builder.append(program, x_mem, out.out_mem);
  out.instructions = program.size() + 1;
  out.prefix = prefix && prefix < program.size();
  if (out.prefix) {
    std::printf("running the first %zu instructions only\n", prefix);
    program.resize(prefix);
  }
  program.push_back(instr_end());
  if (plusarg_u64(env.context(), "show_program", 0)) show_program(program);
  out.job = queue_program(env, images, tag, shape, program, random_valid(env.random(), shape.seq));
  return out;
}

void print_plan(const Env& env, const SpillJob& job) {
  const LayerShape& shape = job.params.shape;
  std::printf("L %u, hidden %u, %u heads, feed-forward %u: %u chunks of %u rows, K and V %s, %zu instructions\n",
              shape.seq, shape.hidden, shape.heads, shape.ffn, job.plan.chunks, job.plan.chunk,
              job.plan.sliced ? "stored and loaded by head" : "kept whole", job.instructions);
  std::printf("activation region %" PRIu64 " bytes (%u rows a group), the layer unchunked %" PRIu64 " bytes\n",
              6 * 64ull * env.build.spad_depth, env.build.spad_depth, unchunked_bytes(shape));
}

// Runs the job to its record, checks status, memory and registers against
// the model and the output against the direct computation. Returns the
// cycles from the doorbell to the completion record, or 0.
uint64_t run_spill_job(Env& env, const SpillJob& job, uint64_t limit, bool direct) {
  size_t records = env.record_responses.size();
  env.ring_doorbell();
  uint64_t doorbell = env.now();
  auto start = std::chrono::steady_clock::now();
  env.wait_idle(limit);
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  uint64_t cycles = env.record_responses.size() > records ? env.record_responses.back() - doorbell : 0;
  std::printf("%" PRIu64 " cycles from the doorbell to the completion record, %.0f s, %.0f cycles a second\n", cycles,
              seconds, seconds > 0 ? (env.now() - doorbell) / seconds : 0.0);

  env.run_model();
  for (const auto& result : env.results) {
    env.report().check(result.status == kStatusOk, "job 0x%x retired with status %u, first fault 0x%02x at 0x%" PRIx64,
                       result.tag, result.status, result.first.code, result.first.address);
  }
  env.report().check(env.record_responses.size() == records + 1, "%zu records written",
                     env.record_responses.size() - records);
  finish(env);
  if (!direct || job.prefix) return cycles;

  const LayerShape& shape = job.params.shape;
  std::vector<int8_t> want = reference_layer(job.params, job.x, job.job.valid, false);
  std::vector<int8_t> got = read_rows(env, job.out_mem, shape.seq, shape.hidden, shape.hidden);
  size_t differ = 0;
  for (size_t e = 0; e < want.size(); ++e) {
    if (got[e] != want[e] && differ++ < 4) {
      std::printf("  row %zu column %zu: got %d, expected %d\n", e / shape.hidden, e % shape.hidden, got[e], want[e]);
    }
  }
  env.report().check(differ == 0, "%zu of %zu outputs differ from the direct computation", differ, want.size());
  return cycles;
}

// A layer whose tensors exceed the activation region of a 256-deep build,
// so that K and V go to memory and come back a head at a time.
void layer_spill(Env& env) {
  start(env);
  Images images;
  const LayerShape shape{128, 256, 4, 1024};
  LayerParams params = random_layer(env.random(), env.build, shape);
  SpillOptions options;
  options.chunk = static_cast<unsigned>(plusarg_u64(env.context(), "chunk", 16));
  options.in_place_softmax = env.random().chance(50);
  options.in_place_layernorm = env.random().chance(50);
  SpillJob job = spill_job(env, images, 0x36000, params, options);
  print_plan(env, job);
  if (!env.report().check(job.plan.fits, "the chunked layer does not fit the build")) return;
  env.report().check(unchunked_bytes(shape) > 6 * 64ull * env.build.spad_depth,
                     "the layer fits the activation region unchunked");
  env.report().check(job.plan.sliced, "K and V were kept whole");
  run_spill_job(env, job, 8000000, true);
}

// A layer that the default build can run only in chunks, since the
// feed-forward hidden tensor of all 512 tokens alone is 1 MiB against the
// 768 KiB activation region. A hidden size of 64 keeps the run short.
void layer_chunked(Env& env) {
  start(env);
  Images images;
  const LayerShape shape{512, 64, 1, 2048};
  LayerParams params = random_layer(env.random(), env.build, shape);
  SpillOptions options;
  options.chunk = 96;
  // K and V would fit whole, but this runs the path of the largest layer
  options.kv = KvMode::sliced;
  options.in_place_softmax = env.random().chance(50);
  SpillJob job = spill_job(env, images, 0x36100, params, options);
  print_plan(env, job);
  if (!env.report().check(job.plan.fits, "the chunked layer does not fit the build")) return;
  env.report().check(static_cast<uint64_t>(shape.seq) * shape.ffn > 6 * 64ull * env.build.spad_depth,
                     "the feed-forward hidden tensor fits the activation region");
  run_spill_job(env, job, 8000000, true);
}

// The largest legal layer behind a 200-cycle memory, checked against the
// model. +prefix=N runs only the first N instructions.
void layer_max(Env& env) {
  start(env);
  slow_memory(env);
  Images images;
  const LayerShape shape{512, 1024, 16, 4096};
  LayerParams params = random_layer(env.random(), env.build, shape);
  // two blocks a sub-stage where two fit a weight half
  for (GemmCase* gemm : {&params.q, &params.k, &params.v, &params.out, &params.up, &params.down}) {
    uint64_t block = 32 + weight_payload_bytes(env.build, gemm->k);
    gemm->blocks_per_stage = 2 * block <= 64ull * env.build.spad_depth ? 2 : 1;
  }
  SpillOptions options;
  options.chunk = 64;
  SpillJob job = spill_job(env, images, 0x36200, params, options);
  print_plan(env, job);
  if (!env.report().check(job.plan.fits, "the largest layer does not fit the build")) return;
  uint64_t cycles = run_spill_job(env, job, plusarg_u64(env.context(), "max_cycles", 40000000), false);
  std::printf("largest layer: %" PRIu64 " cycles from the doorbell to the completion record, %" PRIu64
              " array rows of GEMMs in the model\n",
              cycles, env.model.array_rows());
}

// One GEMM whose X fills the built rows of a group up to the last one, as
// the down projection of layer_spill with 16-row chunks does in a 256-deep
// build. +rows=N takes N rows of 1,024 bytes instead of all the group
// holds, and +copy_only=1 replaces the GEMM by a STORE of X.
void gemm_group_end(Env& env) {
  start(env);
  Images images;
  const unsigned k = 1024, n = 256;
  unsigned group_rows = static_cast<unsigned>(64ull * env.build.spad_depth / k);
  unsigned rows = static_cast<unsigned>(plusarg_u64(env.context(), "rows", std::min(group_rows, 512u)));
  GemmCase gemm = random_gemm(env.random(), rows, k, n, false, false);
  SpadPlace place;
  place.x = 0x60000;
  place.y = 0x80000;
  std::vector<Instr> program;
  PlacedGemm placed = place_gemm_at(env.build, env.both, images.inputs, images.weights, images.outputs, gemm, place, program);
  if (plusarg_u64(env.context(), "copy_only", 0)) {
    std::printf("LOAD and STORE of X only\n");
    placed.y_mem = images.outputs.take(static_cast<uint64_t>(rows) * k);
    program = {program.front(), instr_store(placed.y_mem, place.x, k, rows, k, k)};
  }
  program.push_back(instr_end());
  std::printf("X from 0x%x to 0x%x, %u rows of %u bytes, Y at 0x%x\n", place.x, place.x + rows * k, rows, k, place.y);
  queue_program(env, images, 0x36300, LayerShape{rows, 64, 1, 32}, program, std::vector<bool>(rows, true));
  env.ring_doorbell();
  env.wait_idle(2000000);
  env.run_model();
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "GEMM job status");
  finish(env);
  env.report().check(placed.y_mem != 0, "Y stored");
}

CaseEntry gemm_group_end_entry("gemm_group_end", gemm_group_end);
CaseEntry layer_spill_entry("layer_spill", layer_spill);
CaseEntry layer_chunked_entry("layer_chunked", layer_chunked);
CaseEntry layer_max_entry("layer_max", layer_max);

}  // namespace
