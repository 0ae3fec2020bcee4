#include <memory>

#include "Vsmn_model_shell.h"
#include "smn_arith.h"
#include "smn_dump.h"
#include "smn_jobs.h"
#include "smn_model.h"
#include "smn_tb.h"

using namespace smn;

namespace {

void check_arith(Report& report) {
  report.check(rhaz(5, 1) == 3 && rhaz(-5, 1) == -3, "rhaz rounds halves away from zero");
  report.check(rhaz(4, 1) == 2 && rhaz(-3, 1) == -2 && rhaz(-1, 1) == -1, "rhaz small values");
  report.check(rhaz(7, 0) == 7 && rhaz(-7, 0) == -7, "rhaz with shift 0");
  int128 big = static_cast<int128>(INT64_MAX) * 4;
  report.check(rhaz(big, 63) == 4 && rhaz(-big, 63) == -4, "rhaz of a 65-bit value");
  report.check(sat32(1ll << 40) == INT32_MAX && sat32(-(1ll << 40)) == INT32_MIN, "sat32");
  report.check(sat8(128) == 127 && sat8(-129) == -128 && sat8(-128) == -128, "sat8");

  std::vector<uint8_t> gelu = gelu_table();
  RequantParams params;
  params.factor = 3;
  params.shift = 2;
  RequantResult r = requantize(100, 28, 0, params, gelu.data());
  report.check(r.value == 96 && !r.saturated, "requantize 128 * 3 >> 2");
  r = requantize(INT32_MAX, 5, 0, params, gelu.data());
  report.check(r.value == 127 && r.saturated, "bias add clips at the top");
  params.factor = 1;
  params.shift = 0;
  r = requantize(INT32_MIN, -1, 0, params, gelu.data());
  report.check(r.value == -128 && r.saturated, "bias add clips at the bottom");
  r = requantize(-128, 0, 0, params, gelu.data());
  report.check(r.value == -128 && !r.saturated, "-128 passes unclipped");
  params.residual = true;
  params.res_scale = 200;
  params.res_shift = 3;
  r = requantize(10, 0, -7, params, gelu.data());
  report.check(r.value == -128 && r.saturated, "residual drives a clip");
  r = requantize(10, 0, 3, params, gelu.data());
  report.check(r.value == 10 + 75 && !r.saturated, "residual add");
  params.residual = false;
  params.gelu = true;
  r = requantize(-3, 0, 0, params, gelu.data());
  report.check(r.value == static_cast<int8_t>(gelu[253]), "gelu looks up the byte value");

  bool split_ok = true;
  for (int s = -128; s < 256; ++s) {
    for (int t = -128; t < 128; ++t) {
      if (split_product(s, static_cast<int8_t>(t)) != s * t) split_ok = false;
    }
  }
  report.check(split_ok, "nibble split equals the 8x8 product, signed and unsigned stream");

  const uint8_t text[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  report.check_eq(crc32_of(text, sizeof text), 0xcbf43926u, "crc32 check value");

  std::vector<uint8_t> exp = exp_table();
  std::vector<int8_t> scores = {5, -3, 7, 1, 0, 0, 0, 0};
  std::vector<bool> one(8, false);
  one[2] = true;
  std::vector<uint8_t> p = softmax_row(scores, one, exp.data());
  report.check(p[2] == 255 && p[0] == 0 && p[1] == 0, "softmax row masked to one token");

  std::vector<int8_t> flat(64, 17);
  std::vector<int8_t> gamma(64, 90);
  std::vector<int8_t> beta(64);
  for (unsigned k = 0; k < 64; ++k) beta[k] = static_cast<int8_t>(k * 3 - 90);
  std::vector<int8_t> y = layernorm_row(flat, gamma, beta, 34);
  report.check(y == beta, "zero-variance row gives beta");
  report.check(layernorm_rsqrt(1) == (1ull << 31) && layernorm_rsqrt(4) == (1ull << 30), "rsqrt exact powers");
  uint64_t r3 = layernorm_rsqrt(3);
  report.check(static_cast<int128>(r3) * r3 * 3 <= (static_cast<int128>(1) << 62) &&
                   static_cast<int128>(r3 + 1) * (r3 + 1) * 3 > (static_cast<int128>(1) << 62),
               "rsqrt is the largest fitting value");
}

// Y from the operands directly, without the weight block format
std::vector<int8_t> direct_gemm(const GemmCase& c, const std::vector<uint8_t>& gelu) {
  RequantParams params;
  params.factor = c.factor;
  params.shift = c.shift;
  params.gelu = c.gelu;
  params.residual = c.residual;
  params.res_scale = c.res_scale;
  params.res_shift = c.res_shift;
  std::vector<int8_t> y(static_cast<size_t>(c.seq) * c.n);
  for (unsigned i = 0; i < c.seq; ++i) {
    for (unsigned n = 0; n < c.n; ++n) {
      int32_t acc = 0;
      for (unsigned k = 0; k < c.k; ++k) acc += c.x[i * c.k + k] * c.w[static_cast<size_t>(k) * c.n + n];
      y[i * c.n + n] = requantize(acc, c.bias[n], c.res[i * c.n + n], params, gelu.data()).value;
    }
  }
  return y;
}

struct Ring {
  Memory memory;
  Allocator progs{kProgBase};
  Allocator inputs{kInputBase};
  Allocator weights{kWeightBase};
  Allocator outputs{kOutputBase};
  unsigned count = 0;

  uint64_t add_job(uint32_t tag, unsigned seq, const std::vector<Instr>& program) {
    uint64_t prog = progs.take(program.size() * kInstrBytes, 64);
    uint64_t mask = progs.take(64, 64);
    write_program(memory, prog, program);
    write_mask_all(memory, mask, seq);
    Descriptor desc;
    desc.tag = tag;
    desc.prog = prog;
    desc.prog_len = static_cast<unsigned>(program.size());
    desc.mask = mask;
    desc.seq = seq;
    uint64_t slot = kRingBase + 64ull * count++;
    write_descriptor(memory, slot, desc);
    return slot;
  }
};

void check_jobs(Report& report) {
  Build build;
  Random random(report.seed() * 7 + 1);
  Ring ring;
  std::vector<uint8_t> gelu = gelu_table();
  uint64_t gelu_mem = ring.inputs.take(256);
  ring.memory.write(gelu_mem, gelu.data(), 256);

  // two good GEMM jobs
  std::vector<PlacedGemm> placed;
  for (int job = 0; job < 2; ++job) {
    std::vector<Instr> program;
    program.push_back(instr_load_param(gelu_mem, kParamGelu, 256));
    GemmCase c = random_gemm(random, 24 + 8 * job + job, 96, 64, job == 0, job == 1);
    placed.push_back(place_gemm(build, ring.memory, ring.inputs, ring.weights, ring.outputs, c, 0x40000, program));
    program.push_back(instr_end());
    ring.add_job(0x100 + job, c.seq, program);
  }

  // a corrupted weight block
  std::vector<Instr> bad_crc;
  GemmCase c = random_gemm(random, 8, 64, 64, false, false);
  PlacedGemm corrupt = place_gemm(build, ring.memory, ring.inputs, ring.weights, ring.outputs, c, 0x40000, bad_crc);
  bad_crc.push_back(instr_end());
  uint64_t second_block = corrupt.weight_addr + corrupt.weight_bytes / 2;
  ring.memory.write8(second_block + 40, ring.memory.read8(second_block + 40) ^ 0x10);
  ring.add_job(0x200, 8, bad_crc);

  // malformed descriptor, empty mask, attention step
  uint64_t bad_slot = ring.add_job(0x300, 8, {instr_end()});
  ring.memory.write32(bad_slot + 0x1c, 1);
  uint64_t empty_slot = ring.add_job(0x301, 8, {instr_end()});
  uint64_t empty_mask = ring.memory.read32(empty_slot + 12) | (static_cast<uint64_t>(ring.memory.read32(empty_slot + 16) & 0xff) << 32);
  ring.memory.fill(empty_mask, 0, 64);
  ring.memory.write8(empty_mask + 1, 0x01);
  Instr qk;
  qk.word[0] = kOpQk;
  uint64_t qk_slot = ring.add_job(0x302, 8, {qk, instr_end()});
  uint64_t qk_prog = ring.memory.read32(qk_slot + 4) | (static_cast<uint64_t>(ring.memory.read32(qk_slot + 8) & 0xff) << 32);

  Model model(build);
  model.memory = ring.memory;
  model.set_ring(kRingBase, 16);
  model.set_tail(ring.count);
  model.keep_traces = true;
  std::vector<JobResult> results;
  while (model.pending()) results.push_back(model.run_job());

  report.check_eq(results.size(), 6, "jobs retired");
  for (int job = 0; job < 2; ++job) {
    report.check_eq(results[job].status, kStatusOk, "gemm job status");
    const PlacedGemm& p = placed[job];
    std::vector<int8_t> want = direct_gemm(p.gemm, gelu);
    bool same = true;
    for (unsigned i = 0; i < p.gemm.seq; ++i) {
      for (unsigned n = 0; n < p.gemm.n; ++n) {
        if (static_cast<int8_t>(model.memory.read8(p.y_mem + i * p.y_pitch_mem + n)) != want[i * p.gemm.n + n]) same = false;
      }
    }
    report.check(same, "job %d: Y matches the direct computation", job);
    report.check(results[job].saturations > 0, "job %d counts saturations", job);
    dump_gemm("model_gemm_" + std::to_string(job) + ".txt", p.gemm, gelu, want);
  }
  report.check_eq(results[2].status, kStatusFailed, "corrupted block fails");
  report.check_eq(results[2].retries, 2, "retries of the corrupted block");
  report.check_eq(results[2].first.code, kEvCrcMismatch, "corrupted block code");
  report.check_eq(results[2].first.address, corrupt.weight_addr + corrupt.weight_bytes / 2, "corrupted block address");
  report.check_eq(results[3].status, kStatusRejected, "reserved descriptor word");
  report.check_eq(results[3].first.code, kEvBadDesc, "reserved descriptor word code");
  report.check_eq(results[3].first.address, bad_slot, "bad descriptor address");
  report.check_eq(results[4].first.code, kEvMaskEmpty, "mask with its only token past L");
  report.check_eq(results[5].first.code, kEvNotBuilt, "attention step not built");
  report.check_eq(results[5].first.address, qk_prog, "attention step address");
  report.check_eq(model.fault_count(), 3 + 3, "faults logged");
  report.check_eq(model.jobs_done(), 6, "jobs done");
  report.check_eq(model.ring_head(), 6, "ring head");
  report.check_eq(model.memory.read32(kRingBase + 2 * 64 + 32), 0x80000000u | (2u << 28) | (3u << 24) | (0x22u << 16) | (2u << 8) | 2u,
                  "record word of the failed job");

  // a smaller build refuses the scratchpad rows it does not have
  Build small{8, 8, 256};
  Ring small_ring;
  std::vector<Instr> fits;
  GemmCase s = random_gemm(random, 16, 64, 32, false, false);
  place_gemm(small, small_ring.memory, small_ring.inputs, small_ring.weights, small_ring.outputs, s, 0x40000, fits);
  fits.push_back(instr_end());
  small_ring.add_job(1, 16, fits);
  std::vector<Instr> too_deep;
  place_gemm(small, small_ring.memory, small_ring.inputs, small_ring.weights, small_ring.outputs, s, 0x40000 + 64 * 250, too_deep);
  too_deep.push_back(instr_end());
  uint64_t deep_slot = small_ring.add_job(2, 16, too_deep);
  Model small_model(small);
  small_model.memory = small_ring.memory;
  small_model.set_ring(kRingBase, 4);
  small_model.set_tail(2);
  JobResult small_ok = small_model.run_job();
  JobResult small_bad = small_model.run_job();
  report.check_eq(small_ok.status, kStatusOk, "small build job that fits");
  report.check_eq(small_bad.first.code, kEvNoFit, "small build job past its rows");
  uint64_t deep_prog = small_ring.memory.read32(deep_slot + 4) | (static_cast<uint64_t>(small_ring.memory.read32(deep_slot + 8) & 0xff) << 32);
  report.check_eq(small_bad.first.address, deep_prog, "no-fit address is the LOAD");
}

// random rows for dv/scripts/check_nonlinear.py
void dump_nonlinear(Report& report) {
  Random random(report.seed() * 13 + 5);
  std::vector<uint8_t> exp = exp_table();
  FILE* file = std::fopen("nonlinear_rows.txt", "w");
  if (!file) {
    report.fail("cannot write nonlinear_rows.txt");
    return;
  }
  std::fprintf(file, "exp_scale 0.0625\n");
  for (int row = 0; row < 400; ++row) {
    unsigned length = 8 + random.below(505);
    std::vector<int8_t> scores(length);
    std::vector<bool> valid(length);
    unsigned spread = 1 + random.below(128);
    int centre = static_cast<int>(random.below(256)) - 128;
    bool any = false;
    for (unsigned j = 0; j < length; ++j) {
      int value = centre + static_cast<int>(random.below(2 * spread + 1)) - static_cast<int>(spread);
      scores[j] = static_cast<int8_t>(std::max(-128, std::min(127, value)));
      valid[j] = row % 10 == 0 ? j == length / 2 : random.chance(85);
      any = any || valid[j];
    }
    if (!any) valid[0] = true;
    std::vector<uint8_t> p = softmax_row(scores, valid, exp.data());
    std::vector<int> mask(valid.begin(), valid.end());
    std::fprintf(file, "softmax %u\n", length);
    dump_array(file, "s", scores);
    dump_array(file, "valid", mask);
    dump_array(file, "p", p);
  }
  for (int row = 0; row < 400; ++row) {
    unsigned hidden = 64 * (1 + random.below(16));
    unsigned shift = 33 + random.below(3);
    std::vector<int8_t> x(hidden);
    std::vector<int8_t> gamma(hidden);
    std::vector<int8_t> beta(hidden);
    unsigned spread = row % 25 == 0 ? 0 : 1 + random.below(128);
    int centre = static_cast<int>(random.below(200)) - 100;
    for (unsigned k = 0; k < hidden; ++k) {
      int value = centre + static_cast<int>(random.below(2 * spread + 1)) - static_cast<int>(spread);
      x[k] = static_cast<int8_t>(std::max(-128, std::min(127, value)));
      gamma[k] = random_int8(random);
      beta[k] = static_cast<int8_t>(static_cast<int>(random.below(129)) - 64);
    }
    std::vector<int8_t> y = layernorm_row(x, gamma, beta, shift);
    std::fprintf(file, "layernorm %u %u\n", hidden, shift);
    dump_array(file, "x", x);
    dump_array(file, "gamma", gamma);
    dump_array(file, "beta", beta);
    dump_array(file, "y", y);
  }
  report.check(std::fclose(file) == 0, "nonlinear_rows.txt written");
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Report report(context.get(), "model_selftest");
  check_arith(report);
  check_jobs(report);
  dump_nonlinear(report);
  return report.finish();
}
