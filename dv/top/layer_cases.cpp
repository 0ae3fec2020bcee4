#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

#include "smn_cases.h"
#include "smn_dump.h"
#include "smn_fault_env.h"

using namespace smn;

namespace {

constexpr uint64_t kLayerTarget = 64000;
constexpr double kBusyTarget = 0.85;

uint64_t layer_rows(const Build& build, const LayerShape& shape) {
  unsigned half = build.pe_mults / 2;
  unsigned dh = shape.head_size();
  uint64_t rows = 4 * gemm_rows(build, shape.seq, shape.hidden, shape.hidden) +
                  2 * gemm_rows(build, shape.seq, shape.hidden, shape.ffn);
  uint64_t qk = static_cast<uint64_t>(shape.seq) * ((dh + half - 1) / half) * ((shape.seq + build.num_pe - 1) / build.num_pe);
  uint64_t av = static_cast<uint64_t>(shape.seq) * ((shape.seq + half - 1) / half) * ((dh + build.num_pe - 1) / build.num_pe);
  return rows + shape.heads * (qk + av);
}

bool layer_fits(const Build& build, const LayerShape& shape, const LayerOptions& options) {
  Random scratch(1);
  LayerParams params = random_layer(scratch, build, shape);
  std::vector<Instr> program;
  return append_layer(program, build, params, LayerMemory(), 0, 0, options);
}

// the largest feed-forward width whose weight block fits a weight half
unsigned ffn_limit(const Build& build) {
  unsigned ffn = 4096;
  while (weight_payload_bytes(build, ffn) > 64ull * build.spad_depth) ffn -= 32;
  return ffn;
}

void run_layers(Env& env, const std::vector<LayerJob>& jobs, uint64_t limit) {
  env.ring_doorbell();
  env.wait_idle(limit);
  env.run_model();
  for (const auto& result : env.results) {
    env.report().check(result.status == kStatusOk, "job 0x%x retired with status %u, first fault 0x%02x at 0x%" PRIx64,
                       result.tag, result.status, result.first.code, result.first.address);
  }
  finish(env);
  for (const auto& job : jobs) check_layer_outputs(env, job);
}

// The target layer as software writes it, behind a 200-cycle memory.
void layer_target(Env& env) {
  start(env);
  slow_memory(env);
  Images images;
  const LayerShape shape{64, 256, 4, 1024};
  LayerParams params = random_layer(env.random(), env.build, shape);
  for (GemmCase* gemm : {&params.q, &params.k, &params.v, &params.out, &params.up, &params.down}) gemm->blocks_per_stage = 2;
  LayerOptions options;
  LayerJob layer = layer_job(env, images, 0x30000, {params}, options, random_valid(env.random(), shape.seq));
  env.report().check(layer.fits, "the target layer does not fit the build");
  for (const Instr& instr : layer.job.program) std::printf("  %02x", instr.word[0] & 0xff);
  std::printf("\n");

  uint32_t busy = env.read(kRegArrayBusy);
  uint32_t gemm = env.read(kRegGemmCycles);
  uint32_t active = env.read(kRegJobCycles);
  size_t records = env.record_responses.size();
  env.ring_doorbell();
  uint64_t doorbell = env.now();
  env.wait_idle(2000000);
  busy = env.read(kRegArrayBusy) - busy;
  gemm = env.read(kRegGemmCycles) - gemm;
  active = env.read(kRegJobCycles) - active;
  env.run_model();
  env.report().check_eq(env.results.at(0).status, kStatusOk, "layer job status");
  finish(env);
  check_layer_outputs(env, layer);

  if (!env.report().check(env.record_responses.size() == records + 1, "%zu records written",
                          env.record_responses.size() - records)) {
    return;
  }
  uint64_t cycles = env.record_responses.back() - doorbell;
  uint64_t rows = env.model.array_rows();
  double fraction = gemm ? static_cast<double>(rows) / gemm : 0.0;
  std::printf("target layer: %" PRIu64 " cycles from the doorbell to the completion record (target 64,000), "
              "%u in the record, JOB_CYCLES %u\n",
              cycles, env.mem.memory.read32(env.slot_address(layer.job.slot) + 0x2c), active);
  std::printf("projection and feed-forward GEMMs: %" PRIu64 " array rows in %u GEMM cycles, busy %.1f%% (target 85%%); "
              "ARRAY_BUSY %u with QK and AV\n",
              rows, gemm, 100.0 * fraction, busy);
  env.report().check(busy >= rows && gemm <= active, "ARRAY_BUSY %u below the GEMM rows %" PRIu64 " or GEMM_CYCLES %u above JOB_CYCLES %u",
                     busy, rows, gemm, active);
  env.report().check(cycles <= kLayerTarget, "target layer took %" PRIu64 " cycles, above the 64,000 target", cycles);
  env.report().check(fraction >= kBusyTarget, "array busy %.1f%% of the GEMM cycles, below the 85%% target", 100.0 * fraction);
}

// Random legal layers that fit the build's scratchpad, split into chunks
// of rows where the whole sequence would not fit.
void layer_random(Env& env) {
  start(env);
  Images images;
  const uint64_t budget = 600000;
  std::vector<LayerJob> jobs;
  const unsigned count = 2;
  for (unsigned n = 0; n < count; ++n) {
    LayerShape shape;
    shape.seq = 8 + env.random().below(505);
    shape.hidden = 64 * (1 + env.random().below(16));
    std::vector<unsigned> counts = head_counts(shape.hidden);
    shape.heads = counts[env.random().below(static_cast<uint32_t>(counts.size()))];
    shape.ffn = std::min(ffn_limit(env.build), 32 * (1 + env.random().below(128)));
    LayerOptions options;
    options.in_place_softmax = env.random().chance(50);
    options.in_place_layernorm = env.random().chance(50);
    options.shared_scores = env.random().chance(30);
    auto shrink = [&]() {
      if (shape.seq > 8 && (shape.seq > 128 || env.random().chance(40))) {
        shape.seq = std::max(8u, shape.seq * 3 / 4);
      } else if (shape.ffn > 32 && (shape.ffn > 2 * shape.hidden || env.random().chance(50))) {
        shape.ffn = std::max(32u, shape.ffn / 2 / 32 * 32);
      } else if (shape.hidden > 64) {
        shape.hidden -= 64;
        while (shape.hidden % shape.heads) --shape.heads;
      } else if (shape.seq > 8) {
        shape.seq = std::max(8u, shape.seq * 3 / 4);
      } else {
        return false;
      }
      return true;
    };
    while (layer_rows(env.build, shape) > budget && shrink()) {
    }
    // a program that does not fit takes chunks of rows before it shrinks
    for (;;) {
      options.chunk = 0;
      if (layer_fits(env.build, shape, options)) break;
      for (unsigned chunk = shape.seq / 2; chunk >= 8 && !options.chunk; chunk /= 2) {
        LayerOptions tried = options;
        tried.chunk = chunk;
        if (layer_fits(env.build, shape, tried)) options.chunk = chunk;
      }
      if (options.chunk || !shrink()) break;
    }
    LayerParams params = random_layer(env.random(), env.build, shape);
    std::vector<bool> valid = random_valid(env.random(), shape.seq);
    std::printf("job %u: L %u, hidden %u, %u heads, feed-forward %u, chunks of %u rows%s%s\n", n, shape.seq,
                shape.hidden, shape.heads, shape.ffn, options.chunk ? options.chunk : shape.seq,
                options.in_place_softmax ? ", softmax in place" : "", options.in_place_layernorm ? ", layer norm in place" : "");
    jobs.push_back(layer_job(env, images, 0x31000 + n, {params}, options, valid));
    env.report().check(jobs.back().fits, "job %u does not fit the build", n);
  }
  run_layers(env, jobs, 10000000);
}

// two layers in one job, the second after a BOUNDARY
void layer_boundary(Env& env) {
  start(env);
  Images images;
  LayerShape shape;
  shape.seq = 24 + env.random().below(40);
  shape.hidden = 64 * (2 + env.random().below(3));
  std::vector<unsigned> counts = head_counts(shape.hidden);
  shape.heads = counts[env.random().below(static_cast<uint32_t>(counts.size()))];
  shape.ffn = 32 * (8 + env.random().below(9));
  std::printf("L %u, hidden %u, %u heads, feed-forward %u\n", shape.seq, shape.hidden, shape.heads, shape.ffn);
  std::vector<LayerParams> params = {random_layer(env.random(), env.build, shape),
                                     random_layer(env.random(), env.build, shape)};
  LayerOptions options;
  options.in_place_layernorm = true;
  std::vector<LayerJob> jobs = {layer_job(env, images, 0x32000, params, options, random_valid(env.random(), shape.seq))};
  env.report().check(jobs.back().fits, "the layers do not fit the build");
  env.report().check(std::count_if(jobs.back().job.program.begin(), jobs.back().job.program.end(),
                                   [](const Instr& instr) { return (instr.word[0] & 0xff) == kOpBoundary; }) == 1,
                     "one BOUNDARY between the layers");
  run_layers(env, jobs, 4000000);
}

// memory a step reads: the rows of a LOAD or LOAD_PARAM, the weight blocks of a GEMM
std::pair<uint64_t, uint64_t> read_range(const Build& build, const Instr& instr) {
  uint8_t opcode = instr.word[0] & 0xff;
  uint64_t address = instr.word[1] | (static_cast<uint64_t>(instr.word[2] & 0xff) << 32);
  uint64_t row_bytes = instr.word[4] & 0xffff;
  if (opcode == kOpLoad) return {address, address + ((instr.word[4] >> 16) - 1) * static_cast<uint64_t>(instr.word[5]) + row_bytes};
  if (opcode == kOpLoadParam) return {address, address + row_bytes};
  if (opcode == kOpGemm) {
    unsigned k = instr.word[6] & 0xffff;
    unsigned n = instr.word[6] >> 16;
    return {address, address + (n / build.num_pe) * (32ull + weight_payload_bytes(build, k))};
  }
  return {0, 0};
}

// Two layers behind a BOUNDARY with an SLVERR on the second layer's input
// LOAD: the retry starts at the checkpoint and never runs the first layer
// again.
void layer_boundary_retry(Env& env) {
  start(env);
  Images images;
  LayerShape shape;
  shape.seq = 24 + env.random().below(40);
  shape.hidden = 64 * (2 + env.random().below(3));
  std::vector<unsigned> counts = head_counts(shape.hidden);
  shape.heads = counts[env.random().below(static_cast<uint32_t>(counts.size()))];
  shape.ffn = 32 * (8 + env.random().below(9));
  std::printf("L %u, hidden %u, %u heads, feed-forward %u\n", shape.seq, shape.hidden, shape.heads, shape.ffn);
  std::vector<LayerParams> params = {random_layer(env.random(), env.build, shape),
                                     random_layer(env.random(), env.build, shape)};
  LayerOptions options;
  options.in_place_layernorm = true;
  LayerJob layer = layer_job(env, images, 0x32100, params, options, random_valid(env.random(), shape.seq));
  const std::vector<Instr>& program = layer.job.program;
  if (!env.report().check(layer.fits, "the layers do not fit the build")) return;

  // the checkpoint and the second layer's input LOAD
  int boundary = -1, load = -1;
  for (size_t i = 0; i < program.size(); ++i) {
    uint8_t opcode = program[i].word[0] & 0xff;
    if (opcode == kOpBoundary && boundary < 0) boundary = static_cast<int>(i);
    if (opcode == kOpLoad && boundary >= 0 && load < 0) load = static_cast<int>(i);
  }
  if (!env.report().check(boundary > 0 && load > boundary, "BOUNDARY at %d, second layer's LOAD at %d", boundary, load)) return;
  std::pair<uint64_t, uint64_t> input = read_range(env.build, program[load]);
  env.report().check(input.first == layer.outputs[0], "the second layer loads the first layer's output");

  // one beat of the input gets the error, once
  uint64_t beats = (input.second - input.first) / kBeatBytes;
  uint64_t target = input.first + kBeatBytes * env.random().below(static_cast<uint32_t>(beats));
  env.mem.error_rules.push_back({false, target, target + kBeatBytes, -1, -1, 2, 1});
  std::printf("BOUNDARY at instruction %d of %zu, SLVERR on the LOAD at %d, beat 0x%" PRIx64 "\n", boundary,
              program.size(), load, target);

  // what the first layer reads and writes
  std::vector<std::pair<uint64_t, uint64_t>> first_reads;
  for (int i = 0; i < boundary; ++i) {
    std::pair<uint64_t, uint64_t> range = read_range(env.build, program[i]);
    if (range.second > range.first) first_reads.push_back(range);
  }
  uint64_t output_bytes = static_cast<uint64_t>(shape.seq) * shape.hidden;

  env.mem.log_beats(true);
  uint32_t faults = env.read(kRegFaultCount);
  env.ring_doorbell();
  env.wait_idle(4000000);
  if (!env.report().check(env.mem.errors.size() == 1, "one error response given, not %zu", env.mem.errors.size())) return;
  const ErrorEvent error = env.mem.errors[0];
  std::printf("error response at cycle %" PRIu64 " on the burst at 0x%" PRIx64 "\n", error.cycle, error.address);

  env.run_model([&](unsigned slot) {
    JobScript script;
    if (slot == layer.job.slot) script.injections.push_back({0, load, kEvRdSlverr, kUnitDma, error.address});
    return script;
  });

  // status and retries from the model and the record
  if (!env.report().check(env.results.size() == 1, "%zu jobs retired in the model", env.results.size())) return;
  const JobResult& result = env.results[0];
  env.report().check_eq(result.status, kStatusOk, "model status of the job");
  env.report().check_eq(result.retries, 1, "model retries of the job");
  uint32_t record = env.mem.memory.read32(env.slot_address(layer.job.slot) + 0x20);
  env.report().check_eq(record & 0xff, result.status, "status in the completion record");
  env.report().check_eq((record >> 8) & 0xff, result.retries, "retries in the completion record");
  env.report().check_eq((record >> 16) & 0xff, result.first.code, "first fault code in the completion record");
  env.report().check_eq((record >> 24) & 0xf, result.first.unit, "first fault unit in the completion record");
  uint64_t record_address = env.mem.memory.read32(env.slot_address(layer.job.slot) + 0x30) |
                            (static_cast<uint64_t>(env.mem.memory.read32(env.slot_address(layer.job.slot) + 0x34) & 0xff) << 32);
  env.report().check(record_address == result.first.address, "first fault address 0x%" PRIx64 " in the record, expected 0x%" PRIx64,
                     record_address, result.first.address);

  // the fault log entry
  if (env.report().check(env.model.faults().size() == 1, "%zu faults in the model", env.model.faults().size())) {
    const Fault& want = env.model.faults()[0];
    env.report().check(want.code == kEvRdSlverr && want.unit == kUnitDma && want.address == error.address,
                       "model fault code 0x%02x unit %u address 0x%" PRIx64, want.code, want.unit, want.address);
    fault::expect_entries(env, faults, {{want.code, want.unit, want.address, false, want.attempt, want.job_tag}},
                          "SLVERR on the second layer's input");
  }

  // nothing of the first layer after the error response
  unsigned reread = 0, before = 0;
  for (const auto& range : first_reads) {
    for (uint64_t cycle : env.mem.beat_cycles(range.first, range.second)) {
      if (cycle <= error.cycle) ++before;
      if (cycle > error.cycle && reread++ < 4) {
        std::printf("  read beat of 0x%" PRIx64 "..0x%" PRIx64 " at cycle %" PRIu64 "\n", range.first, range.second, cycle);
      }
    }
  }
  std::printf("%u read beats of the first layer before the fault, %u after\n", before, reread);
  env.report().check(before > 0, "no read beats of the first layer logged before the fault");
  env.report().check(reread == 0, "%u read beats of the first layer's inputs and weights after the fault", reread);
  unsigned rewritten = 0;
  for (const WriteAddress& write : env.writes) {
    if (write.cycle > error.cycle && write.address < layer.outputs[0] + output_bytes &&
        write.address + 8 * kBeatBytes > layer.outputs[0]) {
      ++rewritten;
    }
  }
  env.report().check(rewritten == 0, "%u writes to the first layer's output after the fault", rewritten);

  // the retry reads the second layer's input again
  std::vector<uint64_t> input_beats = env.mem.beat_cycles(input.first, input.second);
  size_t again = std::count_if(input_beats.begin(), input_beats.end(), [&](uint64_t cycle) { return cycle > error.cycle; });
  env.report().check(again >= beats, "%zu beats of the second layer's input after the fault, %" PRIu64 " in it", again, beats);

  finish(env);
  check_layer_outputs(env, layer);
  fault::check_windows(env, 2000);
}

// A layer split into chunks of rows, the feed-forward half after a STORE
// and LOAD spill, against the same layer computed whole.
void rows_chunked(Env& env) {
  start(env);
  Images images;
  bool full = env.build.spad_depth >= 2048;
  LayerShape shape;
  shape.seq = full ? 40 + env.random().below(60) : 48;
  shape.hidden = full ? 128 * (1 + env.random().below(2)) : 128;
  std::vector<unsigned> counts = head_counts(shape.hidden);
  shape.heads = counts[env.random().below(static_cast<uint32_t>(counts.size()))];
  shape.ffn = full ? 256 * (1 + env.random().below(4)) : 512;
  LayerOptions options;
  options.spill = true;
  options.chunk = full ? 8 + env.random().below(shape.seq / 2) : 16 + 8 * env.random().below(2);
  if (shape.seq % options.chunk == 0) ++options.chunk;
  options.in_place_softmax = env.random().chance(50);
  std::printf("L %u, hidden %u, %u heads, feed-forward %u, chunks of %u rows, the last of %u\n", shape.seq, shape.hidden,
              shape.heads, shape.ffn, options.chunk, shape.seq % options.chunk);
  LayerParams params = random_layer(env.random(), env.build, shape);
  std::vector<LayerJob> jobs = {layer_job(env, images, 0x33000, {params}, options, random_valid(env.random(), shape.seq))};
  env.report().check(jobs.back().fits, "the chunks do not fit the build");
  run_layers(env, jobs, 8000000);
}

struct NormJob {
  QueuedJob job;
  unsigned seq = 0, hidden = 0, rows = 0, shift = 0;
  std::vector<int8_t> x, gamma, beta;
  uint64_t y_mem = 0;
};

// a row of each special kind, then rows of random spread
std::vector<int8_t> norm_rows(Random& random, unsigned seq, unsigned hidden) {
  std::vector<int8_t> x(static_cast<size_t>(seq) * hidden);
  for (unsigned i = 0; i < seq; ++i) {
    unsigned spread = 1 + random.below(128);
    int centre = static_cast<int>(random.below(256)) - 128;
    int8_t level = random_int8(random);
    for (unsigned k = 0; k < hidden; ++k) {
      int value = centre + static_cast<int>(random.below(2 * spread + 1)) - static_cast<int>(spread);
      switch (i) {
        case 0: value = level; break;
        case 1: value = -128; break;
        case 2: value = 127; break;
        case 3: value = k % 2 ? 127 : -128; break;
        case 4: value = k == hidden / 3 ? 127 : -128; break;
        default: break;
      }
      x[static_cast<size_t>(i) * hidden + k] = static_cast<int8_t>(std::max(-128, std::min(127, value)));
    }
  }
  return x;
}

NormJob norm_job(Env& env, Images& images, uint32_t tag, unsigned seq, unsigned hidden, unsigned rows, unsigned shift,
                 bool in_place) {
  NormJob out;
  out.seq = seq;
  out.hidden = hidden;
  out.rows = rows ? rows : seq;
  out.shift = shift;
  out.x = norm_rows(env.random(), seq, hidden);
  out.gamma = random_bytes(env.random(), hidden);
  out.beta = random_bytes(env.random(), hidden);
  uint64_t x_mem = images.inputs.take(out.x.size());
  uint64_t norm_mem = images.inputs.take(2ull * hidden);
  env.poke(x_mem, out.x.data(), out.x.size());
  env.poke(norm_mem, out.gamma.data(), hidden);
  env.poke(norm_mem + hidden, out.beta.data(), hidden);
  out.y_mem = images.outputs.take(out.x.size());

  // gamma and beta anywhere in their own halves of the free part of the parameter store
  uint32_t half = (kParamBytes - kParamFree) / 2;
  uint32_t slots = (half - hidden) / 32;
  uint32_t gamma = kParamFree + 32 * env.random().below(slots + 1);
  uint32_t beta = kParamFree + half + 32 * env.random().below(slots + 1);
  if (env.random().chance(50)) std::swap(gamma, beta);
  SpadPlanner planner(env.build);
  uint32_t src = planner.take(SpadPlanner::tensor_bytes(seq, hidden, hidden));
  uint32_t dst = in_place ? src : planner.take(SpadPlanner::tensor_bytes(seq, hidden, hidden), {src});
  env.report().check(planner.ok(), "layer-norm job 0x%x does not fit the build", tag);
  std::vector<Instr> program = {instr_load(x_mem, src, hidden, seq, hidden, hidden),
                                instr_load_param(norm_mem, gamma, hidden),
                                instr_load_param(norm_mem + hidden, beta, hidden),
                                instr_layernorm({src, dst, gamma, beta, hidden, hidden, shift, rows}),
                                instr_store(out.y_mem, dst, hidden, seq, hidden, hidden),
                                instr_end()};
  std::printf("job 0x%x: L %u, hidden %u, R %u, shift %u, gamma at 0x%x, beta at 0x%x%s\n", tag, seq, hidden, out.rows,
              shift, gamma, beta, in_place ? ", in place" : "");
  LayerShape shape{seq, hidden, 1, 32};
  out.job = queue_program(env, images, tag, shape, program, std::vector<bool>(seq, true));
  return out;
}

void check_norm_rows(Env& env, const NormJob& job) {
  unsigned wrong = 0;
  for (unsigned i = 0; i < job.rows; ++i) {
    std::vector<int8_t> row(job.x.begin() + static_cast<size_t>(i) * job.hidden,
                            job.x.begin() + static_cast<size_t>(i + 1) * job.hidden);
    std::vector<int8_t> want = layernorm_row(row, job.gamma, job.beta, job.shift);
    bool flat = std::all_of(row.begin(), row.end(), [&](int8_t value) { return value == row[0]; });
    if (flat) want = job.beta;
    for (unsigned k = 0; k < job.hidden; ++k) {
      if (static_cast<int8_t>(env.mem.memory.read8(job.y_mem + static_cast<uint64_t>(i) * job.hidden + k)) != want[k]) ++wrong;
    }
  }
  env.report().check(wrong == 0, "job 0x%x: %u normalized elements differ from the direct computation", job.job.tag, wrong);
}

// random steps with rows of one value (beta exactly), rows at -128 and
// 127, in place and out of place, R below L
void layernorm_random(Env& env) {
  start(env);
  Images images;
  std::vector<NormJob> jobs;
  bool full = env.build.spad_depth >= 2048;
  for (unsigned n = 0; n < 6; ++n) {
    unsigned hidden = 64 * (1 + env.random().below(16));
    unsigned seq = 8 + env.random().below(full ? 120 : 60);
    while (!full && static_cast<uint64_t>(seq) * hidden > 64ull * env.build.spad_depth) seq = std::max(8u, seq / 2);
    while (!full && static_cast<uint64_t>(seq) * hidden > 64ull * env.build.spad_depth) hidden -= 64;
    unsigned rows = n % 2 ? 0 : 5 + env.random().below(seq - 4);
    unsigned shift = n == 5 ? env.random().below(64) : 30 + env.random().below(7);
    jobs.push_back(norm_job(env, images, 0x34000 + n, seq, hidden, rows, shift, n % 3 == 0));
  }
  env.ring_doorbell();
  env.wait_idle(2000000);
  env.run_model();
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "layer-norm job status");
  finish(env);
  for (const auto& job : jobs) check_norm_rows(env, job);
}

// The design's outputs against a float64 layer norm of the same inputs, by
// dv/scripts/check_nonlinear.py.
void layernorm_accuracy(Env& env) {
  start(env);
  Images images;
  std::vector<NormJob> jobs;
  const unsigned shapes[4][2] = {{128, 1024}, {128, 256}, {256, 64}, {64, 576}};
  for (unsigned n = 0; n < 4; ++n) {
    jobs.push_back(norm_job(env, images, 0x35000 + n, shapes[n][0], shapes[n][1], 0, 33 + env.random().below(3), n % 2));
  }
  env.ring_doorbell();
  env.wait_idle(2000000);
  env.run_model();
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "layer-norm job status");
  finish(env);

  FILE* file = std::fopen("layernorm_rows.txt", "w");
  if (!env.report().check(file != nullptr, "cannot write layernorm_rows.txt")) return;
  for (const auto& job : jobs) {
    for (unsigned i = 0; i < job.rows; ++i) {
      auto row = [&](const std::vector<int8_t>& values) {
        return std::vector<int8_t>(values.begin() + static_cast<size_t>(i) * job.hidden,
                                   values.begin() + static_cast<size_t>(i + 1) * job.hidden);
      };
      std::fprintf(file, "layernorm %u %u\n", job.hidden, job.shift);
      dump_array(file, "x", row(job.x));
      dump_array(file, "gamma", job.gamma);
      dump_array(file, "beta", job.beta);
      dump_array(file, "y", read_rows(env, job.y_mem + static_cast<uint64_t>(i) * job.hidden, 1, job.hidden, job.hidden));
    }
  }
  env.report().check(std::fclose(file) == 0, "layernorm_rows.txt written");
}

CaseEntry layer_target_entry("layer_target", layer_target);
CaseEntry layer_random_entry("layer_random", layer_random);
CaseEntry layer_boundary_entry("layer_boundary", layer_boundary);
CaseEntry layer_boundary_retry_entry("layer_boundary_retry", layer_boundary_retry);
CaseEntry rows_chunked_entry("rows_chunked", rows_chunked);
CaseEntry layernorm_random_entry("layernorm_random", layernorm_random);
CaseEntry layernorm_accuracy_entry("layernorm_accuracy", layernorm_accuracy);

}  // namespace
