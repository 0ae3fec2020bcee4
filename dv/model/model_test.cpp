#include <functional>
#include <memory>

#include "Vsmn_model_shell.h"
#include "smn_arith.h"
#include "smn_dump.h"
#include "smn_jobs.h"
#include "smn_layer.h"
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

  Fault fault;
  bool found = psum_read_fault(1, 37, {29, 3, 17}, fault);
  report.check(found && fault.code == kEvPsumParity && fault.unit == kUnitAccum && fault.address == ((1u << 14) | (37u << 8) | 3u),
               "a partial-sum read with three bad columns is one fault at the lowest");
  report.check(!psum_read_fault(0, 5, {}, fault), "a clean partial-sum read is no fault");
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

  uint64_t add_job(uint32_t tag, unsigned seq, const std::vector<Instr>& program, unsigned hidden = 64,
                   unsigned heads = 1, unsigned ffn = 32) {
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
    desc.hidden = hidden;
    desc.heads = heads;
    desc.ffn = ffn;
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

  // malformed descriptor, empty mask, softmax step
  uint64_t bad_slot = ring.add_job(0x300, 8, {instr_end()});
  ring.memory.write32(bad_slot + 0x1c, 1);
  uint64_t empty_slot = ring.add_job(0x301, 8, {instr_end()});
  uint64_t empty_mask = ring.memory.read32(empty_slot + 12) | (static_cast<uint64_t>(ring.memory.read32(empty_slot + 16) & 0xff) << 32);
  ring.memory.fill(empty_mask, 0, 64);
  ring.memory.write8(empty_mask + 1, 0x01);
  Instr softmax = instr_softmax(0x40000, 0x40000, 32, 32);
  ring.add_job(0x302, 8, {softmax, instr_end()});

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
  report.check_eq(results[5].status, kStatusOk, "softmax step");
  report.check_eq(model.fault_count(), 3 + 2, "faults logged");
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

  // tail moved back onto the job being fetched
  Model ring_model(build);
  ring_model.memory = ring.memory;
  ring_model.set_ring(kRingBase, 4);
  ring_model.set_tail(3);
  ring_model.run_job();
  ring_model.set_tail(1, true);
  report.check(ring_model.pending(), "the job at the head runs after the tail moved back onto it");
  JobResult withdrawn_behind = ring_model.run_job();
  report.check_eq(withdrawn_behind.tag, 0x101, "job at the head when the tail moved back");
  report.check(!ring_model.pending() && ring_model.ring_head() == 2, "ring empty at slot 2 after that job, head %u",
               ring_model.ring_head());
}

// Decode rules of the row steps: every variant is run as the only step of
// a job, L 24, hidden 128, 2 heads, in a build without SOFTMAX and
// LAYERNORM, in one with every step and in the smallest build.
void check_step_rules(Report& report) {
  const unsigned seq = 24, hidden = 128, heads = 2, dh = 64;
  QkFields qk;
  qk.q_addr = 0x40000;
  qk.k_addr = 0x40000 + dh;
  qk.s_addr = 0x60000;
  qk.dh = dh;
  qk.qk_pitch = hidden;
  qk.s_pitch = 32;
  qk.factor = 3;
  qk.shift = 4;
  AvFields av;
  av.p_addr = 0x60000;
  av.v_addr = 0x40000 + 4;
  av.o_addr = 0x80000 + 4;
  av.dh = dh;
  av.p_pitch = 32;
  av.vo_pitch = hidden;
  av.factor = 1;
  LayernormFields ln;
  ln.src = 0x40000;
  ln.dst = 0x80000;
  ln.gamma = 0x200;
  ln.beta = 0x280;
  ln.src_pitch = hidden;
  ln.dst_pitch = hidden;
  ln.shift = 33;

  struct Case {
    const char* what;
    Instr instr;
    uint8_t built;  // expected code where the step is built, 0 for none
    uint8_t small;  // expected code in the 256-row build
  };
  std::vector<Case> cases;
  auto add = [&](const char* what, Instr instr, uint8_t built, uint8_t small = 0xff) {
    cases.push_back({what, instr, built, small == 0xff ? built : small});
  };
  auto qk_with = [&](std::function<void(QkFields&)> change) { QkFields f = qk; change(f); return instr_qk(f); };
  auto av_with = [&](std::function<void(AvFields&)> change) { AvFields f = av; change(f); return instr_av(f); };
  auto ln_with = [&](std::function<void(LayernormFields&)> change) {
    LayernormFields f = ln;
    change(f);
    return instr_layernorm(f);
  };
  auto raw = [](Instr instr, unsigned word, uint32_t value) {
    instr.word[word] = value;
    return instr;
  };
  const uint8_t bad = kEvBadInstr;

  add("QK", instr_qk(qk), 0);
  add("QK, R 1", qk_with([](QkFields& f) { f.rows = 1; }), 0);
  add("QK, R equal to L", qk_with([&](QkFields& f) { f.rows = seq; }), 0);
  add("QK, R above L", qk_with([&](QkFields& f) { f.rows = seq + 1; }), bad);
  add("QK, rows word bit 10", raw(instr_qk(qk), 11, 1u << 10), bad);
  add("QK, flags", raw(instr_qk(qk), 0, kOpQk | 0x100), bad);
  add("QK, word 1", raw(instr_qk(qk), 1, 32), bad);
  add("QK, word 10", raw(instr_qk(qk), 10, 1), bad);
  add("QK, word 15", raw(instr_qk(qk), 15, 1), bad);
  add("QK, shift bit 6", raw(instr_qk(qk), 9, 0x44), bad);
  add("QK, dh not H / heads", qk_with([](QkFields& f) { f.dh = 32; }), bad);
  add("QK, dh word bit 16", raw(instr_qk(qk), 6, dh | 0x10000), bad);
  add("QK, Q address odd", qk_with([](QkFields& f) { f.q_addr += 2; }), bad);
  add("QK, K address at 4", qk_with([](QkFields& f) { f.k_addr += 4; }), 0);
  add("QK, S address at 16", qk_with([](QkFields& f) { f.s_addr += 16; }), bad);
  add("QK, pitch 144", qk_with([](QkFields& f) { f.qk_pitch = 144; }), bad);
  add("QK, Q pitch below dh", qk_with([](QkFields& f) { f.qk_pitch = 32; }), bad);
  add("QK, S pitch below L", qk_with([](QkFields& f) { f.s_pitch = 0; }), bad);
  add("QK, S over Q", qk_with([](QkFields& f) { f.s_addr = 0x40000 + 23 * 128 + 32; }), bad);
  add("QK, S over K", qk_with([](QkFields& f) { f.s_addr = 0x40000 + 23 * 128 + 64; f.q_addr = 0x80000; }), bad);
  add("QK, S just past K", qk_with([](QkFields& f) { f.s_addr = 0x40000 + 23 * 128 + 128; f.q_addr = 0x80000; }), 0);
  add("QK, S across the region end", qk_with([](QkFields& f) { f.s_addr = 0xffe00; }), bad);
  add("QK, Q below the region", qk_with([](QkFields& f) { f.q_addr = 0x3ff00; }), bad);
  add("QK, address bit 21", raw(instr_qk(qk), 5, qk.k_addr | 0x200000), bad);
  add("QK, S past row 255", qk_with([](QkFields& f) { f.s_addr = 0x60000 + 255 * 64; }), 0, kEvNoFit);
  add("QK, K past row 255, R 1", qk_with([](QkFields& f) { f.k_addr = 0x40000 + 64 * 240; f.rows = 1; }), 0, kEvNoFit);

  add("AV", instr_av(av), 0);
  add("AV, R 5", av_with([](AvFields& f) { f.rows = 5; }), 0);
  add("AV, R above L", av_with([&](AvFields& f) { f.rows = seq + 1; }), bad);
  add("AV, P address at 4", av_with([](AvFields& f) { f.p_addr += 4; }), bad);
  add("AV, O address odd", av_with([](AvFields& f) { f.o_addr += 1; }), bad);
  add("AV, P pitch below L", av_with([](AvFields& f) { f.p_pitch = 0; }), bad);
  add("AV, V pitch below dh", av_with([](AvFields& f) { f.vo_pitch = 32; }), bad);
  add("AV, dh not H / heads", av_with([](AvFields& f) { f.dh = 128; }), bad);
  add("AV, O over V", av_with([](AvFields& f) { f.o_addr = f.v_addr + 64; }), bad);
  add("AV, O over P", av_with([](AvFields& f) { f.o_addr = 0x60000 + 32 * 20; }), bad);
  add("AV, word 2", raw(instr_av(av), 2, 1), bad);
  add("AV, O past row 255", av_with([](AvFields& f) { f.o_addr = 0x80000 + 64 * 250; }), 0, kEvNoFit);

  add("SOFTMAX in place", instr_softmax(0x60000, 0x60000, 32, 32), 0);
  add("SOFTMAX out of place", instr_softmax(0x60000, 0x80000, 32, 64, 7), 0);
  add("SOFTMAX, P just past S", instr_softmax(0x60000, 0x60000 + 23 * 32 + 32, 32, 32), 0);
  add("SOFTMAX, P over S", instr_softmax(0x60000, 0x60000 + 23 * 32, 32, 32), bad);
  add("SOFTMAX, same address, other pitch", instr_softmax(0x60000, 0x60000, 32, 64), bad);
  add("SOFTMAX, pitch below L", instr_softmax(0x60000, 0x80000, 32, 0), bad);
  add("SOFTMAX, address at 16", instr_softmax(0x60010, 0x80000, 32, 32), bad);
  add("SOFTMAX, R above L", instr_softmax(0x60000, 0x80000, 32, 32, seq + 1), bad);
  add("SOFTMAX, word 8", raw(instr_softmax(0x60000, 0x80000, 32, 32), 8, 1), bad);
  add("SOFTMAX, word 5", raw(instr_softmax(0x60000, 0x80000, 32, 32), 5, 1), bad);
  add("SOFTMAX, in the weight half", instr_softmax(0x20000, 0x80000, 32, 32), bad);
  add("SOFTMAX, past row 255", instr_softmax(0x60000 + 64 * 250, 0x80000, 32, 32), 0, kEvNoFit);

  add("LAYERNORM", instr_layernorm(ln), 0);
  add("LAYERNORM in place", ln_with([](LayernormFields& f) { f.dst = f.src; }), 0);
  add("LAYERNORM, R 3", ln_with([](LayernormFields& f) { f.rows = 3; }), 0);
  add("LAYERNORM, R above L", ln_with([&](LayernormFields& f) { f.rows = seq + 1; }), bad);
  add("LAYERNORM, same address, other pitch", ln_with([](LayernormFields& f) { f.dst = f.src; f.dst_pitch = 256; }), bad);
  add("LAYERNORM, destination over source", ln_with([](LayernormFields& f) { f.dst = f.src + 128; }), bad);
  add("LAYERNORM, pitch below H", ln_with([](LayernormFields& f) { f.src_pitch = 64; }), bad);
  add("LAYERNORM, gamma at 16", ln_with([](LayernormFields& f) { f.gamma = 0x210; }), bad);
  add("LAYERNORM, beta ends at 16384", ln_with([](LayernormFields& f) { f.beta = 16384 - 128; }), 0);
  add("LAYERNORM, beta past 16384", ln_with([](LayernormFields& f) { f.beta = 16384 - 96; }), bad);
  add("LAYERNORM, gamma word bit 14", raw(instr_layernorm(ln), 5, 0x4200), bad);
  add("LAYERNORM, word 8", raw(instr_layernorm(ln), 8, 1), bad);
  add("LAYERNORM, shift bit 6", raw(instr_layernorm(ln), 9, 0x61), bad);
  add("LAYERNORM, destination past row 255", ln_with([](LayernormFields& f) { f.dst = 0x80000 + 64 * 247; }), 0, kEvNoFit);

  GemmFields gemm;
  gemm.weight_addr = kWeightBase;
  gemm.x_addr = 0x40000;
  gemm.y_addr = 0x60000;
  gemm.k = 64;
  gemm.n = 64;
  gemm.x_pitch = 64;
  gemm.y_pitch = 64;
  gemm.factor = 1;
  gemm.rows = seq + 1;
  add("GEMM, R above L", instr_gemm(gemm), bad);
  gemm.rows = 0;
  add("GEMM, rows word bit 10", raw(instr_gemm(gemm), 11, 1u << 10), bad);
  gemm.x_pitch = 128;
  gemm.y_addr = 0x40000 + 64;
  gemm.y_pitch = 128;
  add("GEMM, Y between the rows of X", instr_gemm(gemm), bad);

  Build full;
  Build small{8, 8, 256};
  for (int pass = 0; pass < 3; ++pass) {
    Build build = pass == 2 ? small : full;
    Ring ring;
    std::vector<uint64_t> programs;
    for (const Case& c : cases) {
      uint64_t slot = ring.add_job(0x400, seq, {c.instr, instr_end()}, hidden, heads);
      programs.push_back(ring.memory.read32(slot + 4) | (static_cast<uint64_t>(ring.memory.read32(slot + 8) & 0xff) << 32));
    }
    Model model(build);
    model.built.softmax = model.built.layernorm = pass > 0;
    model.memory = ring.memory;
    model.set_ring(kRingBase, 128);
    model.set_tail(ring.count);
    for (size_t i = 0; i < cases.size(); ++i) {
      const Case& c = cases[i];
      uint8_t opcode = c.instr.word[0] & 0xff;
      bool unit_step = opcode == kOpSoftmax || opcode == kOpLayernorm;
      uint8_t want = pass == 2 ? c.small : c.built;
      if (pass == 0 && unit_step && want != kEvBadInstr) want = kEvNotBuilt;
      JobResult result = model.run_job();
      uint8_t got = result.status == kStatusOk ? 0 : result.first.code;
      report.check(got == want, "%s, %s: got code 0x%02x, expected 0x%02x", c.what,
                   pass == 0 ? "no softmax or layer norm" : pass == 1 ? "every step built" : "256-row build", got, want);
      if (want) report.check_eq(result.first.address, programs[i], "fault address of a rejected step");
    }
  }
}

// Row steps against direct sums: QK and AV of R < L rows, P unsigned
// against V of -128, softmax of one valid token, a zero-variance row.
void check_step_results(Report& report) {
  Random random(report.seed() * 5 + 3);
  const unsigned seq = 21, hidden = 192, heads = 3, dh = 64, rows = 13;
  Ring ring;
  std::vector<uint8_t> exp = exp_table();
  std::vector<int8_t> q(seq * hidden), k(seq * hidden), gamma(hidden), beta(hidden), x(seq * hidden);
  std::vector<uint8_t> p(seq * 32);
  std::vector<int8_t> v(seq * hidden, -128);
  for (auto& value : q) value = random_int8(random);
  for (auto& value : k) value = random_int8(random);
  for (auto& value : gamma) value = random_int8(random);
  for (auto& value : beta) value = random_int8(random);
  for (auto& value : x) value = random_int8(random);
  for (auto& value : p) value = static_cast<uint8_t>(128 + random.below(128));
  for (unsigned i = 0; i < hidden; ++i) x[2 * hidden + i] = -77;

  uint64_t q_mem = ring.inputs.take(q.size()), k_mem = ring.inputs.take(k.size()), v_mem = ring.inputs.take(v.size());
  uint64_t p_mem = ring.inputs.take(p.size()), x_mem = ring.inputs.take(x.size()), exp_mem = ring.inputs.take(256);
  uint64_t norm_mem = ring.inputs.take(2 * hidden);
  ring.memory.write(q_mem, q.data(), q.size());
  ring.memory.write(k_mem, k.data(), k.size());
  ring.memory.write(v_mem, v.data(), v.size());
  ring.memory.write(p_mem, p.data(), p.size());
  ring.memory.write(x_mem, x.data(), x.size());
  ring.memory.write(exp_mem, exp.data(), 256);
  ring.memory.write(norm_mem, gamma.data(), hidden);
  ring.memory.write(norm_mem + hidden, beta.data(), hidden);
  uint64_t s_out = ring.outputs.take(seq * 32), o_out = ring.outputs.take(seq * hidden);
  uint64_t one_out = ring.outputs.take(seq * 32), y_out = ring.outputs.take(seq * hidden);

  QkFields qk{0x40000 + dh, 0xa0000, 0x60000 + dh, dh, hidden, 32, 5, 10, rows};
  AvFields av{0xc0000, 0xe0000 + 4 * 3, 0x80000 + dh, dh, 32, hidden, -1, 14, rows};
  LayernormFields ln{0x40000 + 0x8000, 0x40000 + 0x8000, 0x200, 0x200 + hidden, hidden, hidden, 34, 0};
  std::vector<Instr> program = {
      instr_load(q_mem, 0x40000, hidden, seq, hidden, hidden),
      instr_load(k_mem, 0x60000, hidden, seq, hidden, hidden),
      instr_load(v_mem, 0x80000, hidden, seq, hidden, hidden),
      instr_load(p_mem, 0xc0000, 32, seq, 32, 32),
      instr_load(x_mem, 0x48000, hidden, seq, hidden, hidden),
      instr_load_param(exp_mem, kParamExp, 256),
      instr_load_param(norm_mem, 0x200, 2 * hidden),
      instr_qk(qk),
      instr_av(av),
      instr_store(s_out, 0xa0000, 32, seq, 32, 32),
      instr_store(o_out, 0xe0000, hidden, seq, hidden, hidden),
      instr_load(s_out, 0xa0000, 32, seq, 32, 32),
      instr_softmax(0xa0000, 0xa0000, 32, 32, 0),
      instr_store(one_out, 0xa0000, 32, seq, 32, 32),
      instr_layernorm(ln),
      instr_store(y_out, 0x48000, hidden, seq, hidden, hidden),
      instr_end(),
  };
  uint64_t slot = ring.add_job(0x500, seq, program, hidden, heads);
  uint64_t mask = ring.memory.read32(slot + 12) | (static_cast<uint64_t>(ring.memory.read32(slot + 16) & 0xff) << 32);
  ring.memory.fill(mask, 0, 64);
  ring.memory.write8(mask + 2, 0x02);  // token 17 alone

  Model model(Build{});
  model.build_all_steps();
  model.memory = ring.memory;
  model.set_ring(kRingBase, 4);
  model.set_tail(1);
  JobResult result = model.run_job();
  report.check_eq(result.status, kStatusOk, "row step job status");

  // S rows below R, then untouched zeros
  bool s_ok = true, s_tail = true, o_ok = true, o_negative = true, o_tail = true;
  uint32_t saturated = 0;
  RequantParams qk_params;
  qk_params.factor = qk.factor;
  qk_params.shift = qk.shift;
  for (unsigned i = 0; i < seq; ++i) {
    for (unsigned j = 0; j < seq; ++j) {
      int8_t got = static_cast<int8_t>(model.memory.read8(s_out + i * 32 + j));
      if (i >= rows) {
        s_tail = s_tail && got == 0;
        continue;
      }
      int64_t acc = 0;
      for (unsigned d = 0; d < dh; ++d) acc += q[i * hidden + dh + d] * k[j * hidden + dh + d];
      int64_t want = sat8(rhaz(static_cast<int128>(acc) * qk.factor, qk.shift));
      if (static_cast<int128>(want) != rhaz(static_cast<int128>(acc) * qk.factor, qk.shift)) ++saturated;
      s_ok = s_ok && got == want;
    }
  }
  for (unsigned i = 0; i < seq; ++i) {
    for (unsigned d = 0; d < hidden; ++d) {
      int8_t got = static_cast<int8_t>(model.memory.read8(o_out + i * hidden + d));
      bool inside = i < rows && d >= 12 && d < 12 + dh;
      if (!inside) {
        o_tail = o_tail && got == 0;
        continue;
      }
      int64_t acc = 0;
      for (unsigned j = 0; j < seq; ++j) acc += static_cast<int64_t>(p[j + i * 32]) * -128;
      int128 scaled = rhaz(static_cast<int128>(acc) * av.factor, av.shift);
      o_ok = o_ok && got == sat8(scaled);
      if (sat8(scaled) != scaled) ++saturated;
      o_negative = o_negative && acc < 0;
    }
  }
  report.check(s_ok, "QK rows below R equal the direct sums");
  report.check(s_tail, "QK leaves rows at and past R alone");
  report.check(o_ok, "AV with P of 128 to 255 and V of -128 equals the direct sums");
  report.check(o_negative, "AV sums of unsigned P and negative V are negative");
  report.check(o_tail, "AV writes only R rows of dh bytes at the O address");
  report.check_eq(result.saturations, saturated, "saturations of QK and AV");

  bool one_ok = true;
  for (unsigned i = 0; i < rows; ++i) {
    for (unsigned j = 0; j < seq; ++j) {
      uint8_t got = model.memory.read8(one_out + i * 32 + j);
      one_ok = one_ok && got == (j == 17 ? 255 : 0);
    }
  }
  report.check(one_ok, "softmax over one valid token gives 255 there and 0 elsewhere");

  bool flat_ok = true;
  for (unsigned kk = 0; kk < hidden; ++kk) {
    flat_ok = flat_ok && static_cast<int8_t>(model.memory.read8(y_out + 2 * hidden + kk)) == beta[kk];
  }
  report.check(flat_ok, "layer norm of a zero-variance row gives beta");
  bool rows_ok = true;
  for (unsigned i = 0; i < seq; ++i) {
    std::vector<int8_t> row(x.begin() + i * hidden, x.begin() + (i + 1) * hidden);
    std::vector<int8_t> want = layernorm_row(row, gamma, beta, ln.shift);
    for (unsigned kk = 0; kk < hidden; ++kk) {
      rows_ok = rows_ok && static_cast<int8_t>(model.memory.read8(y_out + i * hidden + kk)) == want[kk];
    }
  }
  report.check(rows_ok, "layer norm in place with R 0 covers all L rows");
}

// Layer programs of the program builder, run by the model, against the
// layer computed directly: whole, in chunks with a spill, attention alone,
// two layers across a BOUNDARY, in the full and the smallest build.
void check_layer_programs(Report& report) {
  struct Run {
    Build build;
    LayerShape shape;
    LayerOptions options;
    unsigned layers;
  };
  LayerOptions whole;
  LayerOptions chunked;
  chunked.chunk = 11;
  chunked.spill = true;
  chunked.in_place_softmax = false;
  LayerOptions attention;
  attention.attention_only = true;
  attention.shared_scores = true;
  LayerOptions in_place;
  in_place.in_place_layernorm = true;
  in_place.chunk = 16;
  const std::vector<Run> runs = {
      {Build{}, {37, 128, 2, 256}, whole, 1},
      {Build{}, {37, 128, 4, 256}, chunked, 1},
      {Build{}, {20, 576, 16, 64}, attention, 1},
      {Build{}, {24, 64, 16, 96}, in_place, 2},
      {Build{8, 8, 256}, {48, 128, 2, 512}, chunked, 1},
      {Build{8, 8, 256}, {16, 192, 3, 256}, whole, 1},
  };
  Random random(report.seed() * 11 + 2);
  for (size_t n = 0; n < runs.size(); ++n) {
    const Run& run = runs[n];
    Ring ring;
    std::vector<LayerParams> params;
    for (unsigned i = 0; i < run.layers; ++i) params.push_back(random_layer(random, run.build, run.shape));
    std::vector<int8_t> x(static_cast<size_t>(run.shape.seq) * run.shape.hidden);
    for (auto& value : x) value = random_int8(random);
    uint64_t x_mem = ring.inputs.take(x.size());
    ring.memory.write(x_mem, x.data(), x.size());

    std::vector<Instr> program;
    std::vector<uint64_t> outputs;
    uint64_t input = x_mem;
    bool fits = true;
    for (unsigned i = 0; i < run.layers; ++i) {
      if (i) program.push_back(instr_boundary());
      LayerMemory memory = place_layer_params(run.build, ring.memory, ring.inputs, ring.weights, params[i]);
      LayerOptions options = run.options;
      options.spill_mem = ring.outputs.take(x.size());
      outputs.push_back(ring.outputs.take(x.size()));
      fits = append_layer(program, run.build, params[i], memory, input, outputs.back(), options) && fits;
      input = outputs.back();
    }
    program.push_back(instr_end());
    report.check(fits, "layer run %zu fits its build", n);

    std::vector<bool> valid = random_valid(random, run.shape.seq);
    uint64_t slot = ring.add_job(0x600 + n, run.shape.seq, program, run.shape.hidden, run.shape.heads);
    uint64_t mask = ring.memory.read32(slot + 12) | (static_cast<uint64_t>(ring.memory.read32(slot + 16) & 0xff) << 32);
    write_mask(ring.memory, mask, valid, random);

    Model model(run.build);
    model.build_all_steps();
    model.memory = ring.memory;
    model.set_ring(kRingBase, 4);
    model.set_tail(1);
    JobResult result = model.run_job();
    report.check(result.status == kStatusOk, "layer run %zu: status %u, code 0x%02x at 0x%" PRIx64, n, result.status,
                 result.first.code, result.first.address);

    std::vector<int8_t> want = x;
    for (unsigned i = 0; i < run.layers; ++i) {
      want = reference_layer(params[i], want, valid, run.options.attention_only);
      size_t differ = 0;
      for (size_t e = 0; e < want.size(); ++e) {
        if (static_cast<int8_t>(model.memory.read8(outputs[i] + e)) != want[e]) ++differ;
      }
      report.check(differ == 0, "layer run %zu, layer %u: %zu of %zu outputs differ from the direct computation", n, i,
                   differ, want.size());
    }
  }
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
  check_step_rules(report);
  check_step_results(report);
  check_layer_programs(report);
  dump_nonlinear(report);
  return report.finish();
}
