#ifndef SMN_CASES_H
#define SMN_CASES_H

#include <cinttypes>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "smn_env.h"
#include "smn_layer.h"

namespace smn {

// test cases kept outside smn_top_tb.cpp register themselves here
using CaseTable = std::map<std::string, std::function<void(Env&)>>;

inline CaseTable& case_table() {
  static CaseTable table;
  return table;
}

struct CaseEntry {
  CaseEntry(const char* name, std::function<void(Env&)> run) { case_table()[name] = std::move(run); }
};

// the handshake outputs of both ports that are high, and the interrupts
inline std::string active_pins(Vsmn_npu_top* dut, bool interrupts = true) {
  std::string active;
  auto add = [&](bool high, const char* name) {
    if (high) active += std::string(" ") + name;
  };
  add(dut->s_axil_awready, "s_axil_awready");
  add(dut->s_axil_wready, "s_axil_wready");
  add(dut->s_axil_arready, "s_axil_arready");
  add(dut->s_axil_bvalid, "s_axil_bvalid");
  add(dut->s_axil_rvalid, "s_axil_rvalid");
  add(dut->m_axi_arvalid, "m_axi_arvalid");
  add(dut->m_axi_awvalid, "m_axi_awvalid");
  add(dut->m_axi_wvalid, "m_axi_wvalid");
  add(dut->m_axi_rready, "m_axi_rready");
  add(dut->m_axi_bready, "m_axi_bready");
  add(interrupts && dut->irq_done, "irq_done");
  add(interrupts && dut->irq_fault, "irq_fault");
  return active;
}

// memory of the images one test writes
struct Images {
  Allocator progs{kProgBase};
  Allocator inputs{kInputBase};
  Allocator weights{kWeightBase};
  Allocator outputs{kOutputBase};
};

// reset, sweep and ring, with every step of the specification built in the model
inline void start(Env& env, unsigned ring_size = 16) {
  env.reset(8);
  env.report().check_eq(env.read(kRegBuild),
                        env.build.num_pe | (env.build.pe_mults << 8) | (env.build.spad_depth << 16), "BUILD");
  env.wait_sweep();
  env.setup_ring(kRingBase, ring_size);
  env.model.build_all_steps();
}

// the memory of the target layer: 200 cycles each way, never stalled
inline void slow_memory(Env& env) {
  env.mem.settings = MemSettings();
  env.mem.settings.read_latency_min = env.mem.settings.read_latency_max = 200;
  env.mem.settings.write_latency_min = env.mem.settings.write_latency_max = 200;
  env.mem.settings.ar_stall = env.mem.settings.aw_stall = env.mem.settings.w_stall = 0;
  env.mem.settings.r_gap = env.mem.settings.b_gap = 0;
  env.lite_gap = 0;
}

struct QueuedJob {
  unsigned slot = 0;
  uint32_t tag = 0;
  uint64_t prog = 0;
  Descriptor desc;
  std::vector<Instr> program;
  std::vector<bool> valid;
};

// writes the program, the mask and the descriptor; the job starts at the next doorbell
inline QueuedJob queue_program(Env& env, Images& images, uint32_t tag, const LayerShape& shape,
                               const std::vector<Instr>& program, const std::vector<bool>& valid) {
  QueuedJob job;
  job.tag = tag;
  job.program = program;
  job.valid = valid;
  job.prog = images.progs.take(program.size() * kInstrBytes, 64);
  uint64_t mask = images.progs.take(64, 64);
  write_program(env.both, job.prog, program);
  write_mask(env.both, mask, valid, env.random());
  Descriptor& desc = job.desc;
  desc.tag = tag;
  desc.prog = job.prog;
  desc.prog_len = static_cast<unsigned>(program.size());
  desc.mask = mask;
  desc.seq = shape.seq;
  desc.heads = shape.heads;
  desc.hidden = shape.hidden;
  desc.ffn = shape.ffn;
  job.slot = env.queue_job(desc);
  return job;
}

inline std::vector<int8_t> random_bytes(Random& random, size_t count) {
  std::vector<int8_t> bytes(count);
  for (auto& value : bytes) value = random_int8(random);
  return bytes;
}

// L rows of H bytes from memory, as the design left them
inline std::vector<int8_t> read_rows(Env& env, uint64_t address, unsigned rows, unsigned bytes, unsigned pitch) {
  std::vector<int8_t> out(static_cast<size_t>(rows) * bytes);
  for (unsigned i = 0; i < rows; ++i) {
    for (unsigned j = 0; j < bytes; ++j) {
      out[static_cast<size_t>(i) * bytes + j] = static_cast<int8_t>(env.mem.memory.read8(address + static_cast<uint64_t>(i) * pitch + j));
    }
  }
  return out;
}

// A job of whole layers: each layer after the first follows a BOUNDARY,
// loads what it needs and reads the previous layer's output from memory.
struct LayerJob {
  QueuedJob job;
  std::vector<LayerParams> params;
  std::vector<uint64_t> outputs;
  uint64_t x_mem = 0;
  std::vector<int8_t> x;
  bool attention_only = false;
  bool fits = true;
};

inline LayerJob layer_job(Env& env, Images& images, uint32_t tag, const std::vector<LayerParams>& params,
                          const LayerOptions& options, const std::vector<bool>& valid) {
  LayerJob out;
  const LayerShape& shape = params.front().shape;
  out.params = params;
  out.attention_only = options.attention_only;
  out.x = random_bytes(env.random(), static_cast<size_t>(shape.seq) * shape.hidden);
  out.x_mem = images.inputs.take(out.x.size());
  env.poke(out.x_mem, out.x.data(), out.x.size());

  std::vector<Instr> program;
  uint64_t input = out.x_mem;
  for (size_t i = 0; i < params.size(); ++i) {
    if (i) program.push_back(instr_boundary());
    LayerMemory memory = place_layer_params(env.build, env.both, images.inputs, images.weights, params[i]);
    uint64_t output = images.outputs.take(static_cast<uint64_t>(shape.seq) * shape.hidden);
    LayerOptions layer_options = options;
    if (options.spill) layer_options.spill_mem = images.outputs.take(static_cast<uint64_t>(shape.seq) * shape.hidden);
    out.fits = append_layer(program, env.build, params[i], memory, input, output, layer_options) && out.fits;
    out.outputs.push_back(output);
    input = output;
  }
  program.push_back(instr_end());
  out.job = queue_program(env, images, tag, shape, program, valid);
  return out;
}

// the design's output of each layer against the direct computation
inline void check_layer_outputs(Env& env, const LayerJob& layer) {
  const LayerShape& shape = layer.params.front().shape;
  std::vector<int8_t> input = layer.x;
  for (size_t i = 0; i < layer.params.size(); ++i) {
    std::vector<int8_t> want = reference_layer(layer.params[i], input, layer.job.valid, layer.attention_only);
    std::vector<int8_t> got = read_rows(env, layer.outputs[i], shape.seq, shape.hidden, shape.hidden);
    size_t model_differ = 0;
    for (size_t e = 0; e < want.size(); ++e) {
      uint64_t address = layer.outputs[i] + e;
      if (static_cast<int8_t>(env.model.memory.read8(address)) != want[e]) ++model_differ;
    }
    env.report().check(model_differ == 0, "job 0x%x layer %zu: the model's output differs from the direct computation in %zu places",
                       layer.job.tag, i, model_differ);
    size_t differ = 0;
    for (size_t e = 0; e < want.size(); ++e) {
      if (got[e] != want[e] && differ++ < 4) {
        std::printf("  layer %zu of job 0x%x, row %zu column %zu: got %d, expected %d\n", i, layer.job.tag,
                    e / shape.hidden, e % shape.hidden, got[e], want[e]);
      }
    }
    env.report().check(differ == 0, "job 0x%x layer %zu: %zu of %zu outputs differ from the direct computation",
                       layer.job.tag, i, differ, want.size());
    input = want;
  }
}

inline void finish(Env& env) {
  env.compare_memory();
  env.check_registers();
  env.check_quiet();
}

// the divisors of hidden in 1 to 16
inline std::vector<unsigned> head_counts(unsigned hidden) {
  std::vector<unsigned> counts;
  for (unsigned heads = 1; heads <= 16; ++heads) {
    if (hidden % heads == 0) counts.push_back(heads);
  }
  return counts;
}

// array rows of a GEMM as the architecture describes them, for run-time budgets only
inline uint64_t gemm_rows(const Build& build, unsigned rows, unsigned k, unsigned n) {
  return static_cast<uint64_t>(rows) * (k / build.pe_mults) * (n / build.num_pe);
}

}  // namespace smn

#endif
