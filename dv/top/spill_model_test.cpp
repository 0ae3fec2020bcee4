#include <algorithm>
#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <memory>
#include <string>
#include <sys/stat.h>
#include <vector>

#include "Vsmn_model_shell.h"
#include "smn_jobs.h"
#include "smn_layer.h"
#include "smn_model.h"
#include "smn_spill.h"
#include "smn_tb.h"

using namespace smn;

namespace {

double seconds_since(std::chrono::steady_clock::time_point start) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
}

template <class T>
bool write_binary(const std::string& path, const std::vector<T>& values) {
  FILE* file = std::fopen(path.c_str(), "wb");
  if (!file) return false;
  size_t written = std::fwrite(values.data(), sizeof(T), values.size(), file);
  return std::fclose(file) == 0 && written == values.size();
}

// Operands, scales and the model's output of one layer, for
// dv/scripts/check_layer.py. Arrays are raw little-endian files.
bool dump_layer(const std::string& folder, const LayerParams& p, const std::vector<int8_t>& x,
                const std::vector<bool>& valid, const std::vector<int8_t>& y) {
  mkdir(folder.c_str(), 0755);
  FILE* meta = std::fopen((folder + "/layer.txt").c_str(), "w");
  if (!meta) return false;
  const LayerShape& s = p.shape;
  std::fprintf(meta, "shape %u %u %u %u\n", s.seq, s.hidden, s.heads, s.ffn);
  bool ok = true;
  auto gemm = [&](const char* name, const GemmCase& c) {
    std::fprintf(meta, "gemm %s %u %u %d %u %d %d %u %u\n", name, c.k, c.n, c.factor, c.shift, c.gelu ? 1 : 0,
                 c.residual ? 1 : 0, c.res_scale, c.res_shift);
    ok = write_binary(folder + "/w_" + name + ".bin", c.w) && ok;
    ok = write_binary(folder + "/bias_" + name + ".bin", c.bias) && ok;
  };
  gemm("q", p.q);
  gemm("k", p.k);
  gemm("v", p.v);
  gemm("out", p.out);
  gemm("up", p.up);
  gemm("down", p.down);
  std::fprintf(meta, "qk %d %u\n", p.qk_factor, p.qk_shift);
  std::fprintf(meta, "av %d %u\n", p.av_factor, p.av_shift);
  std::fprintf(meta, "norm %u %u\n", p.ln1_shift, p.ln2_shift);
  ok = std::fclose(meta) == 0 && ok;

  std::vector<uint8_t> mask(valid.begin(), valid.end());
  ok = write_binary(folder + "/x.bin", x) && ok;
  ok = write_binary(folder + "/valid.bin", mask) && ok;
  ok = write_binary(folder + "/gelu.bin", gelu_table()) && ok;
  ok = write_binary(folder + "/exp.bin", exp_table()) && ok;
  ok = write_binary(folder + "/gamma1.bin", p.gamma1) && ok;
  ok = write_binary(folder + "/beta1.bin", p.beta1) && ok;
  ok = write_binary(folder + "/gamma2.bin", p.gamma2) && ok;
  ok = write_binary(folder + "/beta2.bin", p.beta2) && ok;
  ok = write_binary(folder + "/y.bin", y) && ok;
  return ok;
}

struct ModelRun {
  JobResult result;
  SpillPlan plan;
  std::vector<int8_t> x, y;
  std::vector<bool> valid;
  size_t instructions = 0;
};

ModelRun run_on_model(Random& random, const Build& build, const LayerParams& params, const SpillOptions& options) {
  ModelRun run;
  const LayerShape& shape = params.shape;
  Memory memory;
  Allocator progs{kProgBase}, inputs{kInputBase}, weights{kWeightBase}, outputs{kOutputBase};
  LayerMemory placed = place_layer_params(build, memory, inputs, weights, params);
  run.x.resize(static_cast<size_t>(shape.seq) * shape.hidden);
  for (auto& value : run.x) value = random_int8(random);
  uint64_t x_mem = inputs.take(run.x.size());
  memory.write(x_mem, run.x.data(), run.x.size());
  uint64_t out_mem = outputs.take(run.x.size());
  SpillMemory spill = take_spill_memory(outputs, shape);

  std::vector<Instr> program;
  SpillBuilder builder(build, params, placed, spill, options);
  run.plan = builder.append(program, x_mem, out_mem);
  program.push_back(instr_end());
  run.instructions = program.size();
  if (!run.plan.fits) return run;

  run.valid = random_valid(random, shape.seq);
  uint64_t prog = progs.take(program.size() * kInstrBytes, 64);
  uint64_t mask = progs.take(64, 64);
  write_program(memory, prog, program);
  write_mask(memory, mask, run.valid, random);
  Descriptor desc;
  desc.tag = 0x5000;
  desc.prog = prog;
  desc.prog_len = static_cast<unsigned>(program.size());
  desc.mask = mask;
  desc.seq = shape.seq;
  desc.heads = shape.heads;
  desc.hidden = shape.hidden;
  desc.ffn = shape.ffn;
  write_descriptor(memory, kRingBase, desc);

  Model model(build);
  model.build_all_steps();
  model.memory = memory;
  model.set_ring(kRingBase, 4);
  model.set_tail(1);
  run.result = model.run_job();
  run.y.resize(run.x.size());
  model.memory.read(out_mem, run.y.data(), run.y.size());
  return run;
}

// The largest legal layer, dumped for the NumPy check.
void largest_layer(Report& report) {
  Random random(report.seed() * 11 + 5);
  Build build;
  const LayerShape shape{512, 1024, 16, 4096};
  LayerParams params = random_layer(random, build, shape);
  SpillOptions options;
  options.chunk = 64;
  auto start = std::chrono::steady_clock::now();
  ModelRun run = run_on_model(random, build, params, options);
  double elapsed = seconds_since(start);
  if (!report.check(run.plan.fits, "the largest layer does not fit in chunks of %u rows", options.chunk)) return;
  std::printf("largest layer: L %u, hidden %u, %u heads, feed-forward %u, %u chunks of %u rows, K and V %s, "
              "%zu instructions, %.1f s on the model\n",
              shape.seq, shape.hidden, shape.heads, shape.ffn, run.plan.chunks, run.plan.chunk,
              run.plan.sliced ? "loaded by head" : "resident", run.instructions, elapsed);
  report.check(run.plan.sliced, "whole K and V of the largest layer were planned into the scratchpad");
  report.check_eq(run.result.status, kStatusOk, "status of the largest layer");
  report.check(dump_layer("layer_max", params, run.x, run.valid, run.y), "layer_max written");
}

// Small layers in both K and V modes against the direct computation, and
// dumped for the NumPy check as well.
void small_layers(Report& report) {
  Random random(report.seed() * 13 + 7);
  const Build builds[2] = {Build{}, Build{8, 8, 256}};
  for (unsigned n = 0; n < 6; ++n) {
    const Build& build = builds[n % 2];
    LayerShape shape;
    LayerParams params;
    SpillOptions options;
    ModelRun run;

    // redraw shapes whose head slices a 256-deep group cannot hold
    for (unsigned draw = 0; draw < 20 && !run.plan.fits; ++draw) {
      shape.seq = 8 + random.below(120);
      shape.hidden = 64 * (1 + random.below(4));
      do {
        shape.heads = 1 + random.below(16);
      } while (shape.hidden % shape.heads);
      shape.ffn = 32 * (1 + random.below(build.spad_depth < 2048 ? 16 : 32));
      params = random_layer(random, build, shape);
      options.chunk = 8 * (1 + random.below(std::min(8u, std::max(1u, (shape.seq - 1) / 8))));
      options.kv = n == 0 ? KvMode::resident : n == 1 ? KvMode::automatic : KvMode::sliced;
      options.in_place_softmax = random.chance(50);
      options.in_place_layernorm = random.chance(50);
      run = run_on_model(random, build, params, options);
      while (!run.plan.fits && options.chunk > 8) {
        options.chunk -= 8;
        run = run_on_model(random, build, params, options);
      }
    }
    std::printf("layer %u: build %u/%u/%u, L %u, hidden %u, %u heads (%u a slice), feed-forward %u, chunks of %u rows, "
                "K and V %s\n",
                n, build.num_pe, build.pe_mults, build.spad_depth, shape.seq, shape.hidden, shape.heads,
                heads_per_slice(shape.head_size()), shape.ffn, run.plan.chunk, run.plan.sliced ? "loaded by head" : "resident");
    if (!report.check(run.plan.fits, "layer %u does not fit in chunks of %u rows", n, options.chunk)) continue;
    report.check_eq(run.result.status, kStatusOk, "status of a small layer");
    std::vector<int8_t> want = reference_layer(params, run.x, run.valid, false);
    size_t differ = 0;
    for (size_t e = 0; e < want.size(); ++e) differ += want[e] != run.y[e];
    report.check(differ == 0, "layer %u: %zu of %zu outputs differ from the direct computation", n, differ, want.size());
    report.check(dump_layer("layer_small_" + std::to_string(n), params, run.x, run.valid, run.y), "layer %u written", n);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Report report(context.get(), "model_layer_max");
  small_layers(report);
  largest_layer(report);
  return report.finish();
}
