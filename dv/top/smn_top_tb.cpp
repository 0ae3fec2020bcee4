#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>

#include "Vsmn_npu_top.h"
#include "smn_cases.h"
#include "smn_dump.h"
#include "smn_env.h"
#include "smn_regs.h"

using namespace smn;

namespace {

constexpr uint32_t kIdValue = SMN_ID_VALUE;
constexpr uint64_t kFaultBound = 2000;

struct Layout {
  Allocator progs{kProgBase};
  Allocator inputs{kInputBase};
  Allocator weights{kWeightBase};
  Allocator outputs{kOutputBase};
  uint64_t gelu_mem = 0;
};

struct Job {
  unsigned slot = 0;
  uint32_t tag = 0;
  uint64_t prog = 0;
  unsigned seq = 0;
  std::vector<Instr> program;
  std::vector<PlacedGemm> gemms;
};

unsigned gemm_unit(const Build& build) {
  unsigned unit = 32;
  while (unit % build.num_pe || unit % build.pe_mults) unit += 32;
  return unit;
}

// reset, sweep and ring, with the identity registers checked on the way
void bring_up(Env& env, unsigned ring_size = 16) {
  env.reset(8);
  env.report().check_eq(env.read(kRegId), kIdValue, "ID");
  uint32_t build = env.read(kRegBuild);
  env.report().check_eq(build, env.build.num_pe | (env.build.pe_mults << 8) | (env.build.spad_depth << 16), "BUILD");
  env.wait_sweep();
  env.setup_ring(kRingBase, ring_size);
}

void load_gelu(Env& env, Layout& layout) {
  if (layout.gelu_mem) return;
  std::vector<uint8_t> table = gelu_table();
  layout.gelu_mem = layout.inputs.take(256);
  env.poke(layout.gelu_mem, table.data(), table.size());
}

// places the program and its mask and queues the descriptor
Job queue(Env& env, Layout& layout, uint32_t tag, unsigned seq, const std::vector<Instr>& program,
          uint64_t prog_address = 0) {
  Job job;
  job.tag = tag;
  job.seq = seq;
  job.program = program;
  job.prog = prog_address ? prog_address : layout.progs.take(program.size() * kInstrBytes, 64);
  uint64_t mask = layout.progs.take(64, 64);
  write_program(env.both, job.prog, program);
  write_mask_all(env.both, mask, seq);
  Descriptor desc;
  desc.tag = tag;
  desc.prog = job.prog;
  desc.prog_len = static_cast<unsigned>(program.size());
  desc.mask = mask;
  desc.seq = seq;
  job.slot = env.queue_job(desc);
  return job;
}

// a job of GEMMs, each loading its operands, optionally with a BOUNDARY between them
Job gemm_job(Env& env, Layout& layout, uint32_t tag, const std::vector<GemmCase>& cases, bool boundaries = false,
             uint32_t spad_base = kSpadActBase) {
  std::vector<Instr> program;
  std::vector<PlacedGemm> placed;
  bool gelu = false;
  for (const auto& c : cases) gelu = gelu || c.gelu;
  if (gelu) {
    load_gelu(env, layout);
    program.push_back(instr_load_param(layout.gelu_mem, kParamGelu, 256));
  }
  for (size_t i = 0; i < cases.size(); ++i) {
    if (boundaries && i > 0) program.push_back(instr_boundary());
    placed.push_back(place_gemm(env.build, env.both, layout.inputs, layout.weights, layout.outputs, cases[i],
                                spad_base, program));
  }
  program.push_back(instr_end());
  Job job = queue(env, layout, tag, cases.front().seq, program);
  job.gemms = placed;
  return job;
}

int index_of(const Job& job, uint8_t opcode, int nth = 0) {
  for (size_t i = 0; i < job.program.size(); ++i) {
    if ((job.program[i].word[0] & 0xff) == opcode && nth-- == 0) return static_cast<int>(i);
  }
  return -1;
}

std::vector<int8_t> design_y(Env& env, const PlacedGemm& placed) {
  std::vector<int8_t> y(static_cast<size_t>(placed.gemm.seq) * placed.gemm.n);
  for (unsigned i = 0; i < placed.gemm.seq; ++i) {
    for (unsigned n = 0; n < placed.gemm.n; ++n) {
      y[static_cast<size_t>(i) * placed.gemm.n + n] =
          static_cast<int8_t>(env.mem.memory.read8(placed.y_mem + static_cast<uint64_t>(i) * placed.y_pitch_mem + n));
    }
  }
  return y;
}

void dump_job(Env& env, const Job& job, unsigned& counter) {
  for (const auto& placed : job.gemms) {
    if (!placed.y_mem) continue;
    std::string path = "gemm_" + std::to_string(counter++) + ".txt";
    env.report().check(dump_gemm(path, placed.gemm, gelu_table(), design_y(env, placed)), "%s written", path.c_str());
  }
}

void finish_checks(Env& env) {
  env.compare_memory();
  env.check_registers();
  env.check_quiet();
}

void check_fault_windows(Env& env) {
  for (const auto& window : env.fault_windows) {
    env.report().check(window.quiet != 0 && window.quiet - window.posted <= kFaultBound,
                       "port not quiet within %" PRIu64 " cycles of the fault posted at %" PRIu64 " (quiet at %" PRIu64 ")",
                       kFaultBound, window.posted, window.quiet);
  }
}

// random GEMM shapes within a row budget so that a run stays short
GemmCase shaped_gemm(Env& env, unsigned seq, unsigned k, unsigned n, bool gelu, bool residual) {
  GemmCase c = random_gemm(env.random(), seq, k, n, gelu, residual);
  c.blocks_per_stage = 1 + env.random().below(4);
  // a sub-stage must fit one weight half of the build
  unsigned fit = static_cast<unsigned>(64ull * env.build.spad_depth / weight_payload_bytes(env.build, k));
  c.blocks_per_stage = std::max(1u, std::min(c.blocks_per_stage, fit));
  // +stage_blocks=N fixes the sub-stage size, to tell weight staging from the rest
  unsigned forced = static_cast<unsigned>(plusarg_u64(env.context(), "stage_blocks", 0));
  if (forced) c.blocks_per_stage = forced;
  return c;
}

// tests

void test_gemm_random(Env& env) {
  bring_up(env);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  auto round_up = [&](unsigned value) { return std::max(unit, (value + unit - 1) / unit * unit); };
  const uint64_t budget = env.report().seed() == 1 ? 40000 : 60000;

  struct Shape {
    unsigned seq, k, n;
  };
  std::vector<Shape> shapes = {{9, round_up(4096), round_up(32)}, {512, round_up(64), round_up(32)}, {37, round_up(256), round_up(96)}};
  for (int i = 0; i < 3; ++i) {
    unsigned seq = 8 + env.random().below(505);
    unsigned k = round_up(64 + env.random().below(4033));
    unsigned n = round_up(32 + env.random().below(480));
    // X, the residual and Y must share the activation region
    auto footprint = [&]() { return static_cast<uint64_t>(seq) * (k + 2 * n) + 256; };
    while (footprint() > kSpadActEnd - kSpadActBase) seq = std::max(8u, seq * 3 / 4);
    while (static_cast<uint64_t>(seq) * (k / env.build.pe_mults) * (n / env.build.num_pe) > budget) {
      if (n > unit) {
        n = round_up(n / 2);
      } else if (k > round_up(64)) {
        k = round_up(k / 2);
      } else {
        seq = std::max(8u, seq / 2);
      }
    }
    shapes.push_back({seq, k, n});
  }

  std::vector<Job> jobs;
  uint32_t tag = 0x1000;
  for (size_t i = 0; i < shapes.size(); ++i) {
    bool gelu = i % 3 == 1;
    bool residual = i % 3 == 2;
    std::printf("job %zu: L %u K %u N %u%s%s\n", i, shapes[i].seq, shapes[i].k, shapes[i].n, gelu ? " gelu" : "",
                residual ? " residual" : "");
    jobs.push_back(gemm_job(env, layout, tag++, {shaped_gemm(env, shapes[i].seq, shapes[i].k, shapes[i].n, gelu, residual)}));
  }
  env.ring_doorbell();
  env.wait_idle(3000000);
  env.run_model();
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "job status");
  finish_checks(env);
  unsigned counter = 0;
  for (const auto& job : jobs) dump_job(env, job, counter);
}

void test_gemm_boundary(Env& env) {
  bring_up(env);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  std::vector<GemmCase> cases = {shaped_gemm(env, 24, 2 * unit, 2 * unit, false, false),
                                 shaped_gemm(env, 24, unit, 3 * unit, true, false),
                                 shaped_gemm(env, 24, 3 * unit, unit, false, true)};
  Job first = gemm_job(env, layout, 0x2000, cases, true);

  // a chain through the scratchpad: the second GEMM reads the first one's Y
  std::vector<Instr> program;
  GemmCase a = shaped_gemm(env, 40, 2 * unit, 2 * unit, false, false);
  PlacedGemm pa = place_gemm(env.build, env.both, layout.inputs, layout.weights, layout.outputs, a, kSpadActBase, program, false);
  GemmCase b = shaped_gemm(env, 40, 2 * unit, unit, false, false);
  std::vector<Instr> unused;
  PlacedGemm pb = place_gemm(env.build, env.both, layout.inputs, layout.weights, layout.outputs, b, 0x80000, unused);
  GemmFields chained = pb.fields;
  chained.x_addr = pa.fields.y_addr;
  chained.x_pitch = pa.fields.y_pitch;
  program.push_back(instr_gemm(chained));
  program.push_back(unused.back());
  program.push_back(instr_boundary());
  program.push_back(instr_end());
  queue(env, layout, 0x2001, 40, program);

  env.ring_doorbell();
  env.wait_idle(2000000);
  env.run_model();
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "job status");
  finish_checks(env);
  unsigned counter = 0;
  dump_job(env, first, counter);
}

void test_store_load(Env& env) {
  bring_up(env);
  env.mem.settings.write_latency_min = 1500;
  env.mem.settings.write_latency_max = 2000;
  Layout layout;
  unsigned bytes = 256;
  unsigned rows = 12;
  std::vector<uint8_t> data(bytes * rows);
  for (auto& value : data) value = static_cast<uint8_t>(env.random().next());
  uint64_t source = layout.inputs.take(data.size());
  env.poke(source, data.data(), data.size());
  uint64_t middle = layout.outputs.take(data.size());
  uint64_t target = layout.outputs.take(data.size());
  std::vector<Instr> program = {
      instr_load(source, 0x40000, bytes, rows, bytes, bytes),
      instr_store(middle, 0x40000, bytes, rows, bytes, bytes),
      instr_load(middle, 0x60000, bytes, rows, bytes, bytes),
      instr_store(target, 0x60000, bytes, rows, bytes, bytes),
      instr_end(),
  };
  queue(env, layout, 0x3000, 16, program);
  env.ring_doorbell();
  env.wait_idle(400000);
  env.run_model();
  env.report().check_eq(env.results.at(0).status, kStatusOk, "job status");
  std::vector<uint8_t> copy(data.size());
  env.mem.memory.read(target, copy.data(), copy.size());
  env.report().check(copy == data, "the LOAD after the STORE saw the stored data");
  finish_checks(env);
}

void test_late_slverr(Env& env) {
  bring_up(env);
  env.mem.settings.write_latency_min = 300;
  env.mem.settings.write_latency_max = 600;
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  Job job = gemm_job(env, layout, 0x4000, {shaped_gemm(env, 16, 2 * unit, 2 * unit, false, false)});
  const PlacedGemm& placed = job.gemms.back();
  uint64_t last = placed.y_mem + static_cast<uint64_t>(placed.gemm.seq) * placed.y_pitch_mem - kBeatBytes;
  env.mem.error_rules.push_back({true, last, last + kBeatBytes, 3, -1, 2, 1});
  gemm_job(env, layout, 0x4001, {shaped_gemm(env, 16, unit, unit, false, false)});
  env.ring_doorbell();
  env.wait_idle(600000);

  if (!env.report().check(env.mem.errors.size() == 1, "one error response was given, not %zu", env.mem.errors.size())) return;
  Injection injection{0, index_of(job, kOpStore), kEvWrSlverr, kUnitDma, env.mem.errors[0].address};
  env.run_model([&](unsigned slot) {
    JobScript script;
    if (slot == job.slot) script.injections.push_back(injection);
    return script;
  });
  env.report().check_eq(env.results.at(0).retries, 1, "retries after the late SLVERR");
  finish_checks(env);
  check_fault_windows(env);
}

void test_reset_random(Env& env) {
  env.report().check(env.sram_problem.empty(), "%s", env.sram_problem.c_str());
  env.report().check(!env.sram.instances().empty(), "RAM models found for the random fill");
  env.sram.fill_all(static_cast<uint32_t>(env.report().seed()));
  bring_up(env);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  gemm_job(env, layout, 0x5000, {shaped_gemm(env, 33, 2 * unit, 2 * unit, true, false)});
  env.ring_doorbell();
  env.wait_idle(600000);
  env.run_model();
  env.report().check_eq(env.results.at(0).status, kStatusOk, "first job after reset");
  finish_checks(env);
}

// register access in the very first cycle after rst_n rises
void first_cycle_access(Env& env, const char* when, VerilatedContext* context) {
  bool quiet_reset = plusarg_u64(context, "reset_assert_off", 0) != 0;
  if (quiet_reset) context->assertOn(false);
  env.dut()->rst_n = 0;
  env.idle(6);
  env.mem.reset();
  env.model.reset();
  env.dut()->rst_n = 1;
  uint64_t released = env.now();
  env.start_read(kRegId, 0);
  env.start_write(kRegRetryLimit, 5, 0xf, 0);
  env.cycle();
  if (quiet_reset) context->assertOn(true);
  while (env.lite_busy() && env.running()) env.cycle();
  env.report().check_eq(env.last_read(), kIdValue, "ID read in the first cycle");
  env.report().check(env.lite_read_accept_cycle() == released + 1, "%s: read not accepted in the first cycle (%" PRIu64 " vs %" PRIu64 ")",
                     when, env.lite_read_accept_cycle(), released + 1);
  env.report().check(env.lite_write_accept_cycle() == released + 1, "%s: write not accepted in the first cycle", when);
  env.report().check_eq(env.read(kRegRetryLimit), 5, "RETRY_LIMIT written in the first cycle");
  env.report().check_eq(env.read(kRegRingHead), 0, "RING_HEAD after reset");
  env.report().check_eq(env.read(kRegRingSize), 0, "RING_SIZE after reset");
  env.report().check_eq(env.read(kRegAxiTimeout), 4096, "AXI_TIMEOUT after reset");
  env.report().check_eq(env.read(kRegCoalCount), 1, "COAL_COUNT after reset");
  env.report().check_eq(env.read(kRegJobsDone), 0, "JOBS_DONE after reset");
  env.report().check_eq(env.read(kRegFaultCount), 0, "FAULT_COUNT after reset");
  env.report().check_eq(env.read(kRegIrqStatus), 0, "IRQ_STATUS after reset");
  env.write(kRegRetryLimit, 2);
}

void test_reset_traffic(Env& env) {
  first_cycle_access(env, "power-on", env.context());
  env.wait_sweep();
  env.setup_ring(kRingBase, 8);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  Job job = gemm_job(env, layout, 0x6000, {shaped_gemm(env, 64, 4 * unit, 4 * unit, false, false)});
  env.ring_doorbell();
  uint64_t start = env.now();
  while (env.running() && env.mem.outstanding() < 4 && env.now() - start < 200000) env.cycle();
  env.report().check(env.mem.outstanding() >= 4, "traffic under way before the reset");

  // the interrupted job's output and record may have landed in part
  const PlacedGemm& placed = job.gemms.back();
  env.model.dont_care.fill(placed.y_mem, 1, static_cast<size_t>(placed.gemm.seq) * placed.y_pitch_mem);
  env.model.dont_care.fill(env.slot_address(job.slot) + 32, 1, 32);
  first_cycle_access(env, "mid-traffic", env.context());
  env.wait_sweep();

  env.setup_ring(kRingBase + 0x10000, 8);
  gemm_job(env, layout, 0x6001, {shaped_gemm(env, 24, 2 * unit, unit, false, true)});
  env.ring_doorbell();
  env.wait_idle(600000);
  env.run_model();
  env.report().check_eq(env.results.at(0).status, kStatusOk, "job after the reset");
  finish_checks(env);
}

// Finds the RAM words that hold one scratchpad word: a LOAD writes eight
// bytes into it, and every other byte it writes is zero, which the sweep
// left there already.
struct WordLocation {
  size_t instance = 0;
  unsigned word = 0;
};

std::vector<WordLocation> locate_word(Env& env, Layout& layout, uint32_t spad_address) {
  env.report().check(env.sram_problem.empty(), "%s", env.sram_problem.c_str());
  std::vector<uint8_t> row(32, 0);
  for (unsigned i = 0; i < 8; ++i) row[i] = static_cast<uint8_t>(0x5a + 17 * i);
  uint64_t source = layout.inputs.take(32);
  env.poke(source, row.data(), row.size());
  auto before = env.sram.snapshot();
  queue(env, layout, 0x7fff, 8, {instr_load(source, spad_address, 32, 1, 32, 32), instr_end()});
  env.ring_doorbell();
  env.wait_idle(100000);
  auto after = env.sram.snapshot();
  std::vector<WordLocation> found;
  for (size_t i = 0; i < before.size(); ++i) {
    for (size_t w = 0; w < before[i].size(); ++w) {
      if (before[i][w] != after[i][w]) found.push_back({i, static_cast<unsigned>(w)});
    }
  }
  env.report().check(!found.empty() && found.size() <= 2, "scratchpad word 0x%x found in %zu RAM words", spad_address, found.size());
  return found;
}

// runs a GEMM job whose X word at spad_address gets bit flips after its LOAD
Job flipped_job(Env& env, Layout& layout, const std::vector<WordLocation>& where, unsigned bits, uint32_t tag,
                uint32_t x_spad) {
  unsigned unit = gemm_unit(env.build);
  Job job = gemm_job(env, layout, tag, {shaped_gemm(env, 16, 2 * unit, unit, false, false)}, false, x_spad);
  const PlacedGemm& placed = job.gemms.back();
  env.mem.hold_rules.push_back({false, placed.weight_addr, placed.weight_addr + placed.weight_bytes, 2, -1});
  env.mem.log_beats(true);
  env.ring_doorbell();

  uint64_t x_mem = job.program[0].word[1] | (static_cast<uint64_t>(job.program[0].word[2] & 0xff) << 32);
  uint64_t x_end = x_mem + static_cast<uint64_t>(placed.gemm.seq) * placed.fields.x_pitch;
  uint64_t start = env.now();
  while (env.running() && env.mem.last_beat_cycle(x_end - kBeatBytes, x_end) == 0 && env.now() - start < 200000) env.cycle();
  env.idle(200);
  if (!where.empty()) {
    for (unsigned b = 0; b < bits; ++b) env.sram.flip(where[0].instance, where[0].word, b * 3);
  }
  env.mem.hold_rules.clear();
  env.mem.release_held();
  return job;
}

void test_ecc_double(Env& env) {
  bring_up(env);
  Layout layout;
  const uint32_t word = kSpadActBase;
  auto where = locate_word(env, layout, word);
  Job job = flipped_job(env, layout, where, 2, 0x7000, word);
  env.wait_idle(400000);
  unsigned unit = gemm_unit(env.build);
  gemm_job(env, layout, 0x7001, {shaped_gemm(env, 16, unit, unit, false, false)});
  env.ring_doorbell();
  env.wait_idle(400000);

  env.run_model([&](unsigned slot) {
    JobScript script;
    if (slot == job.slot) script.injections.push_back({0, index_of(job, kOpGemm), kEvEccDouble, kUnitArray, word});
    return script;
  });
  env.report().check_eq(env.results.at(1).status, kStatusOk, "job with the double-bit error after its retry");
  finish_checks(env);
  check_fault_windows(env);
}

void test_ecc_single(Env& env) {
  bring_up(env);
  Layout layout;
  const uint32_t word = kSpadActBase + 0x1000;
  auto where = locate_word(env, layout, word);
  uint32_t corrected = env.read(kRegEccCorr);
  flipped_job(env, layout, where, 1, 0x7100, word);
  env.wait_idle(400000);
  env.run_model();
  env.report().check_eq(env.results.at(1).status, kStatusOk, "job with a single-bit error");
  env.report().check(env.read(kRegEccCorr) > corrected, "ECC_CORR did not count the corrected error");
  env.report().check_eq(env.read(kRegEccAddr), word, "ECC_ADDR");
  finish_checks(env);
}

void test_crc_mismatch(Env& env) {
  bring_up(env);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  env.mem.log_beats(true);
  Job bad = gemm_job(env, layout, 0x8000, {shaped_gemm(env, 16, 2 * unit, 2 * unit, false, false)});
  const PlacedGemm& placed = bad.gemms.back();
  uint64_t block = placed.weight_addr + placed.weight_bytes / 2;
  uint64_t corrupt = block + 32 + env.random().below(static_cast<uint32_t>(placed.weight_bytes / 2 - 32));
  env.mem.memory.write8(corrupt, env.mem.memory.read8(corrupt) ^ 0x04);
  env.model.memory.write8(corrupt, env.model.memory.read8(corrupt) ^ 0x04);
  gemm_job(env, layout, 0x8001, {shaped_gemm(env, 16, 2 * unit, unit, false, false)});
  env.ring_doorbell();
  env.wait_idle(800000);
  env.run_model();
  env.report().check_eq(env.results.at(0).status, kStatusFailed, "job with a corrupted weight block");
  env.report().check_eq(env.results.at(0).retries, 2, "retries of the corrupted block");
  env.report().check_eq(env.results.at(1).status, kStatusOk, "job after the failed one");
  for (const auto& window : env.fault_windows) {
    uint64_t arrived = env.mem.last_beat_cycle(block, block + placed.weight_bytes / 2, window.posted);
    env.report().check(arrived != 0 && window.posted - arrived <= kFaultBound,
                       "CRC fault posted at %" PRIu64 ", block complete at %" PRIu64, window.posted, arrived);
  }
  finish_checks(env);
  check_fault_windows(env);
}

void test_slverr_read(Env& env) {
  bring_up(env);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  Job job = gemm_job(env, layout, 0x9000, {shaped_gemm(env, 48, 2 * unit, 2 * unit, false, true)});
  uint64_t x_mem = job.program[0].word[1] | (static_cast<uint64_t>(job.program[0].word[2] & 0xff) << 32);
  env.mem.error_rules.push_back({false, x_mem + 256, x_mem + 1024, 1, static_cast<int>(env.random().below(8)), 2, 1});
  Job decerr = gemm_job(env, layout, 0x9001, {shaped_gemm(env, 16, 2 * unit, 2 * unit, false, false)});
  const PlacedGemm& placed = decerr.gemms.back();
  env.mem.error_rules.push_back({false, placed.weight_addr + 32, placed.weight_addr + 64, 2, -1, 3, 1});
  gemm_job(env, layout, 0x9002, {shaped_gemm(env, 16, unit, unit, false, false)});
  env.ring_doorbell();
  env.wait_idle(800000);

  if (!env.report().check(env.mem.errors.size() == 2, "two error responses given, not %zu", env.mem.errors.size())) return;
  std::map<unsigned, Injection> injections;
  injections[job.slot] = {0, index_of(job, kOpLoad), kEvRdSlverr, kUnitDma, env.mem.errors[0].address};
  injections[decerr.slot] = {0, index_of(decerr, kOpGemm), kEvRdDecerr, kUnitDma, env.mem.errors[1].address};
  env.run_model([&](unsigned slot) {
    JobScript script;
    if (injections.count(slot)) script.injections.push_back(injections[slot]);
    return script;
  });
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "job status after a transient error");

  // logged within the bound of the error response
  for (size_t i = 0; i < env.mem.errors.size() && i < env.fault_windows.size(); ++i) {
    uint64_t delay = env.fault_windows[i].posted - env.mem.errors[i].cycle;
    std::printf("error response at %" PRIu64 ", fault posted %" PRIu64 " cycles later, port quiet %" PRIu64 " cycles after that\n",
                env.mem.errors[i].cycle, delay, env.fault_windows[i].quiet - env.fault_windows[i].posted);
    env.report().check(delay <= kFaultBound, "fault posted %" PRIu64 " cycles after the error response", delay);
  }
  env.report().check(env.fault_windows.size() >= 2, "fault interrupt seen %zu times", env.fault_windows.size());
  finish_checks(env);
  check_fault_windows(env);
}

void test_nofit(Env& env) {
  bring_up(env);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  bool small = env.build.spad_depth < 2048;
  uint32_t rows_bytes = 64 * env.build.spad_depth;
  gemm_job(env, layout, 0xa000, {shaped_gemm(env, 16, 2 * unit, 2 * unit, false, false)});
  // X runs past the rows a smaller build has
  Job deep = gemm_job(env, layout, 0xa001, {shaped_gemm(env, 16, 2 * unit, unit, false, false)}, false,
                      kSpadActBase + rows_bytes - 4 * 64);
  // one weight block larger than a weight half of a small build
  GemmCase wide = shaped_gemm(env, 8, 4096, unit, false, false);
  wide.blocks_per_stage = 1;
  gemm_job(env, layout, 0xa002, {wide});
  gemm_job(env, layout, 0xa003, {shaped_gemm(env, 16, unit, unit, false, false)});

  // two blocks per sub-stage where one block fits a weight half and two do not
  uint64_t half = 64ull * env.build.spad_depth;
  unsigned pair_k = unit;
  while (2ull * weight_payload_bytes(env.build, pair_k) <= half) pair_k += unit;
  GemmCase pair = shaped_gemm(env, 8, pair_k, 2 * env.build.num_pe < 32 ? 32 : 2 * env.build.num_pe, false, false);
  pair.blocks_per_stage = 2;
  Job pair_job = gemm_job(env, layout, 0xa004, {pair});
  // more blocks per sub-stage than the GEMM has: its largest sub-stage holds all its blocks and fits
  unsigned few_n = std::max(32u, env.build.num_pe);
  unsigned few_blocks = few_n / env.build.num_pe;
  unsigned few_k = unit;
  while ((few_blocks + 1ull) * weight_payload_bytes(env.build, few_k) <= half) few_k += unit;
  env.report().check(few_blocks * weight_payload_bytes(env.build, few_k) <= half, "%u blocks of K %u fit a weight half",
                     few_blocks, few_k);
  GemmCase single = shaped_gemm(env, 8, few_k, few_n, false, false);
  single.blocks_per_stage = few_blocks + 1;
  gemm_job(env, layout, 0xa005, {single});
  std::printf("sub-stage cases: K %u, one block %u bytes, weight half %" PRIu64 " bytes\n", pair_k,
              weight_payload_bytes(env.build, pair_k), half);

  env.ring_doorbell();
  env.wait_idle(1500000);
  env.run_model();
  env.report().check_eq(env.results.at(0).status, kStatusOk, "job that fits");
  env.report().check_eq(env.results.at(1).status, small ? kStatusRejected : kStatusOk, "X near the last built row");
  if (small) {
    env.report().check_eq(env.results.at(1).first.code, kEvNoFit, "X past the built rows");
    env.report().check_eq(env.results.at(1).first.address, deep.prog, "NO_FIT at the LOAD");
  }
  bool fits = static_cast<uint64_t>(weight_payload_bytes(env.build, 4096)) <= 64ull * env.build.spad_depth;
  env.report().check_eq(env.results.at(2).status, fits ? kStatusOk : kStatusRejected, "block against the weight half");
  if (!fits) env.report().check_eq(env.results.at(2).first.code, kEvNoFit, "block larger than a weight half");
  env.report().check_eq(env.results.at(3).status, kStatusOk, "job after the rejected ones");
  env.report().check(pair.n / env.build.num_pe >= 2, "the sub-stage case has %u blocks", pair.n / env.build.num_pe);
  env.report().check_eq(env.results.at(4).status, kStatusRejected, "two blocks per sub-stage past a weight half");
  env.report().check_eq(env.results.at(4).first.code, kEvNoFit, "sub-stage larger than a weight half");
  env.report().check_eq(env.results.at(4).first.address, pair_job.prog + kInstrBytes * index_of(pair_job, kOpGemm),
                        "NO_FIT at the GEMM");
  env.report().check_eq(env.results.at(5).status, kStatusOk, "sub-stage size above the blocks of the GEMM");
  finish_checks(env);
}

void test_malformed(Env& env) {
  bring_up(env, 64);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  auto base_desc = [&](const std::vector<Instr>& program) {
    Descriptor desc;
    desc.tag = 0;
    desc.prog = layout.progs.take(program.size() * kInstrBytes, 64);
    desc.prog_len = static_cast<unsigned>(program.size());
    desc.mask = layout.progs.take(64, 64);
    desc.seq = 16;
    write_program(env.both, desc.prog, program);
    write_mask_all(env.both, desc.mask, 16);
    return desc;
  };

  // descriptors, each with one field out of range or a reserved bit set
  uint32_t tag = 0xb000;
  std::vector<std::function<void(Descriptor&, uint32_t*)>> bad_descs = {
      [](Descriptor& d, uint32_t*) { d.seq = 7; },
      [](Descriptor& d, uint32_t*) { d.seq = 513; },
      [](Descriptor& d, uint32_t*) { d.heads = 0; },
      [](Descriptor& d, uint32_t*) { d.heads = 3; },
      [](Descriptor& d, uint32_t*) { d.hidden = 96; },
      [](Descriptor& d, uint32_t*) { d.hidden = 1088; },
      [](Descriptor& d, uint32_t*) { d.ffn = 0; },
      [](Descriptor& d, uint32_t*) { d.ffn = 48; },
      [](Descriptor& d, uint32_t*) { d.prog_len = 0; },
      [](Descriptor& d, uint32_t*) { d.prog += 32; },
      [](Descriptor& d, uint32_t*) { d.mask += 32; },
      [](Descriptor&, uint32_t* extra) { extra[7] = 1; },
      [](Descriptor&, uint32_t* extra) { extra[2] = 0x100; },
      [](Descriptor&, uint32_t* extra) { extra[5] = 0x400; },
  };
  for (auto& mutate : bad_descs) {
    Descriptor desc = base_desc({instr_end()});
    desc.tag = tag++;
    uint32_t extra[8] = {};
    mutate(desc, extra);
    auto words = desc.words();
    unsigned slot = env.queue_job(desc);
    for (unsigned i = 0; i < 8; ++i) env.poke32(env.slot_address(slot) + 4 * i, words[i] | extra[i]);
  }

  // an empty mask: the only valid token lies past L
  {
    Descriptor desc = base_desc({instr_end()});
    desc.tag = tag++;
    std::vector<uint8_t> mask(64, 0);
    mask[3] = 0x01;
    env.poke(desc.mask, mask.data(), mask.size());
    env.queue_job(desc);
  }

  // instructions
  std::vector<Instr> bad_instrs;
  Instr unknown;
  unknown.word[0] = 0x05;
  bad_instrs.push_back(unknown);
  Instr high_bits = instr_end();
  high_bits.word[0] |= 0x10000;
  bad_instrs.push_back(high_bits);
  Instr boundary = instr_boundary();
  boundary.word[15] = 1;
  bad_instrs.push_back(boundary);
  bad_instrs.push_back(instr_load(kInputBase, 0x00000, 64, 1, 64, 64));
  bad_instrs.push_back(instr_load(kInputBase, 0x40000, 0, 1, 64, 64));
  bad_instrs.push_back(instr_load(kInputBase + 16, 0x40000, 64, 1, 64, 64));
  bad_instrs.push_back(instr_store(kOutputBase, 0x40010, 64, 1, 64, 64));
  bad_instrs.push_back(instr_load(kInputBase, 0xfffe0, 64, 1, 64, 64));
  bad_instrs.push_back(instr_load(kInputBase, 0xff000, 64, 65, 64, 64));
  bad_instrs.push_back(instr_load(kInputBase, 0x40000, 2880, 357, 2880, 2880));
  bad_instrs.push_back(instr_load_param(kInputBase, 0x3fe0, 64));
  Instr param_flags = instr_load_param(kInputBase, 0x200, 64);
  param_flags.word[0] |= 0x100;
  bad_instrs.push_back(param_flags);
  GemmFields gemm;
  gemm.weight_addr = kWeightBase;
  gemm.x_addr = 0x40000;
  gemm.y_addr = 0x60000;
  gemm.k = unit;
  gemm.n = unit;
  gemm.x_pitch = unit;
  gemm.y_pitch = unit;
  gemm.factor = 1;
  auto gemm_variant = [&](std::function<void(GemmFields&)> mutate) {
    GemmFields f = gemm;
    mutate(f);
    bad_instrs.push_back(instr_gemm(f));
  };
  gemm_variant([](GemmFields& f) { f.k = 48; });
  gemm_variant([](GemmFields& f) { f.n = 4128; f.y_pitch = 4128; });
  gemm_variant([](GemmFields& f) { f.gelu = true; f.residual = true; f.res_addr = 0x80000; });
  gemm_variant([](GemmFields& f) { f.y_addr = 0x40000 + 32; });
  gemm_variant([](GemmFields& f) { f.x_pitch = f.k - 32; });
  gemm_variant([](GemmFields& f) { f.blocks_per_stage = 0; });
  gemm_variant([](GemmFields& f) { f.x_addr = 0x20000; });
  gemm_variant([](GemmFields& f) { f.x_addr = 0xfff00; f.y_addr = 0x60000; });
  gemm_variant([](GemmFields& f) { f.y_addr = 0xfff00; });
  {
    Instr reserved = instr_gemm(gemm);
    reserved.word[9] |= 0x40;
    bad_instrs.push_back(reserved);
  }
  // attention and row steps, well formed
  Instr qk;
  qk.word[0] = kOpQk;
  qk.word[3] = 0x40000;
  qk.word[4] = 0x80000;
  qk.word[5] = 0x60000;
  qk.word[6] = 64;
  qk.word[7] = 64 | (64u << 16);
  qk.word[8] = 1;
  Instr av = qk;
  av.word[0] = kOpAv;
  Instr softmax;
  softmax.word[0] = kOpSoftmax;
  softmax.word[3] = 0x40000;
  softmax.word[4] = 0x80000;
  softmax.word[7] = 64 | (64u << 16);
  Instr layernorm;
  layernorm.word[0] = kOpLayernorm;
  layernorm.word[3] = 0x40000;
  layernorm.word[4] = 0x80000;
  layernorm.word[5] = 0x200;
  layernorm.word[6] = 0x300;
  layernorm.word[7] = 64 | (64u << 16);
  layernorm.word[9] = 33;
  // each breaks one rule of its step
  auto with = [](Instr instr, unsigned word, uint32_t value) {
    instr.word[word] = value;
    return instr;
  };
  bad_instrs.push_back(with(qk, 6, 32));
  bad_instrs.push_back(with(qk, 11, 17));
  bad_instrs.push_back(with(qk, 4, 0x40000 + 15 * 64 + 32));
  bad_instrs.push_back(with(qk, 3, 0x40002));
  bad_instrs.push_back(with(av, 7, 8 | (64u << 16)));
  bad_instrs.push_back(with(av, 4, 0x60000 + 64));
  bad_instrs.push_back(with(av, 10, 1));
  bad_instrs.push_back(with(softmax, 4, 0x40020));
  bad_instrs.push_back(with(layernorm, 6, 0x3fe0));
  GemmFields rows_past = gemm;
  rows_past.rows = 17;
  bad_instrs.push_back(instr_gemm(rows_past));

  for (const Instr& instr : bad_instrs) {
    // a good step ahead of the bad one
    std::vector<Instr> program = {instr_load(kInputBase, 0x40000, 64, 2, 64, 64), instr, instr_end()};
    Descriptor desc = base_desc(program);
    desc.tag = tag++;
    env.queue_job(desc);
  }
  std::vector<uint8_t> zeros(4096, 0);
  env.poke(kInputBase, zeros.data(), zeros.size());
  gemm_job(env, layout, tag++, {shaped_gemm(env, 16, unit, unit, false, false)});
  env.ring_doorbell();
  env.wait_idle(2000000);
  env.run_model();
  for (size_t i = 0; i + 1 < env.results.size(); ++i) {
    env.report().check(env.results[i].status == kStatusRejected, "malformed job %zu (tag 0x%x) got status %u", i,
                       env.results[i].tag, env.results[i].status);
  }
  env.report().check_eq(env.results.back().status, kStatusOk, "good job after the malformed ones");
  finish_checks(env);
}

void test_engine_reset(Env& env) {
  bring_up(env);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  Job victim = gemm_job(env, layout, 0xc000, {shaped_gemm(env, 64, 8 * unit, 4 * unit, false, false)});
  gemm_job(env, layout, 0xc001, {shaped_gemm(env, 16, 2 * unit, unit, true, false)});
  env.ring_doorbell();
  uint64_t start = env.now();
  while (env.running() && env.mem.outstanding() < 3 && env.now() - start < 200000) env.cycle();
  env.idle(env.random().below(300));
  env.write(kRegCtrl, kCtrlEnable | kCtrlEngineReset);
  env.report().check(env.read(kRegStatus) & kStatusResetting, "RESETTING after the engine reset request");
  env.wait_idle(800000);
  env.run_model([&](unsigned slot) {
    JobScript script;
    if (slot == victim.slot) script.engine_reset_attempt = 0;
    return script;
  });
  env.report().check_eq(env.results.at(0).status, kStatusEngineReset, "job retired by the engine reset");
  env.report().check_eq(env.results.at(1).status, kStatusOk, "job after the engine reset");
  env.report().check(env.read(kRegStatus) & kStatusSweepDone, "sweep done after the engine reset");
  finish_checks(env);
}

void test_axi_timeout(Env& env) {
  bring_up(env);
  env.write(kRegAxiTimeout, 300);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  Job job = gemm_job(env, layout, 0xd000, {shaped_gemm(env, 16, 2 * unit, unit, false, false)});
  uint64_t x_mem = job.program[0].word[1] | (static_cast<uint64_t>(job.program[0].word[2] & 0xff) << 32);
  env.mem.hold_rules.push_back({false, x_mem, x_mem + 64, 1, 1});
  env.expect_orphans = true;
  env.ring_doorbell();
  env.wait_idle(200000);
  env.report().check(env.read(kRegStatus) & kStatusHalted, "HALTED after the time-out");

  // HALTED is set while the job still drains, so its status is read once it has retired
  uint64_t halted = env.now();
  uint32_t status = env.read(kRegStatus);
  while ((status & kStatusBusy) && env.running() && env.now() - halted < 20000) status = env.read(kRegStatus);
  if (!env.report().check(!(status & kStatusBusy), "the timed-out job has not retired %" PRIu64 " cycles after HALTED",
                          env.now() - halted)) {
    return;
  }
  env.report().check(status & kStatusHalted, "HALTED after the timed-out job retired");
  env.report().check_eq(env.read(kRegLastStatus) & 0xff, kStatusEngineFault, "LAST_STATUS after the time-out");

  // the late response is accepted and dropped, then an engine reset
  env.idle(500);
  env.mem.release_held();
  env.idle(200);
  env.report().check_eq(env.mem.outstanding(), 0, "orphan response taken");
  env.expect_orphans = false;
  if (!env.report().check(env.mem.held_addresses.size() == 1, "one response held, not %zu", env.mem.held_addresses.size())) return;
  Injection injection{0, index_of(job, kOpLoad), kEvAxiTimeout, kUnitDma, env.mem.held_addresses[0]};
  env.run_model([&](unsigned slot) {
    JobScript script;
    if (slot == job.slot) script.injections.push_back(injection);
    return script;
  });
  env.write(kRegCtrl, kCtrlEnable | kCtrlEngineReset);
  env.model.engine_reset();
  env.wait_sweep();
  env.report().check(!(env.read(kRegStatus) & kStatusHalted), "HALTED clear after the engine reset");
  gemm_job(env, layout, 0xd001, {shaped_gemm(env, 16, 2 * unit, unit, false, true)});
  env.ring_doorbell();
  env.wait_idle(400000);
  env.run_model();
  env.report().check_eq(env.results.back().status, kStatusOk, "job after the engine reset");
  finish_checks(env);
}

void test_end_decerr(Env& env) {
  bring_up(env);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  const uint64_t hole = 0x0100400000ull;
  env.mem.error_rules.push_back({false, hole, hole + 4096, -1, 0, 3, -1});
  env.mem.forbidden.push_back({hole, hole + 4096});
  std::vector<Instr> program;
  GemmCase c = shaped_gemm(env, 16, 2 * unit, unit, false, false);
  place_gemm(env.build, env.both, layout.inputs, layout.weights, layout.outputs, c, kSpadActBase, program);
  program.push_back(instr_end());
  queue(env, layout, 0xe000, 16, program, hole - program.size() * kInstrBytes);
  env.ring_doorbell();
  env.wait_idle(400000);
  env.run_model();
  env.report().check_eq(env.results.at(0).status, kStatusOk, "program ending before DECERR memory");
  env.report().check(env.mem.errors.empty(), "the design read past the program");
  finish_checks(env);
}

void test_bias_latch(Env& env) {
  bring_up(env);
  env.mem.settings.read_latency_min = 2;
  env.mem.settings.read_latency_max = 6;
  env.mem.settings.write_latency_min = 2;
  env.mem.settings.write_latency_max = 6;
  env.mem.settings.ar_stall = env.mem.settings.r_gap = env.mem.settings.w_stall = 2;
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  unsigned k64 = std::max(64u, unit);
  GemmCase many_tiles = shaped_gemm(env, 64, k64, 16 * env.build.num_pe < 32 ? 32 : 16 * env.build.num_pe, false, false);
  if (!plusarg_u64(env.context(), "stage_blocks", 0)) many_tiles.blocks_per_stage = 8;
  GemmCase tall = shaped_gemm(env, 72, std::max(256u, unit), 2 * unit, false, false);
  Job first = gemm_job(env, layout, 0xf000, {many_tiles});
  Job second = gemm_job(env, layout, 0xf001, {tall});
  env.ring_doorbell();
  env.wait_idle(800000);
  env.run_model();
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "job status");
  finish_checks(env);
  unsigned counter = 0;
  dump_job(env, first, counter);
  dump_job(env, second, counter);
}

// Gives each GEMM's X, residual and Y a group of their own, taking each
// from the group with the most room left, so the array never waits on one
// group's 64 bytes per cycle for two of its operands.
class GroupPlanner {
 public:
  explicit GroupPlanner(const Build& build) : group_bytes_(64ull * build.spad_depth) {
    for (unsigned group = kFirstGroup; group <= kLastGroup; ++group) used_[group] = 0;
  }

  SpadPlace place(const GemmCase& c) {
    std::vector<unsigned> taken;
    SpadPlace place;
    place.x = take(static_cast<uint64_t>(c.seq) * row_pitch(c.k), taken);
    if (c.residual) place.residual = take(static_cast<uint64_t>(c.seq) * row_pitch(c.n), taken);
    place.y = take(static_cast<uint64_t>(c.seq) * row_pitch(c.n), taken);
    return place;
  }

  bool fits() const { return fits_; }

  static unsigned group_of(uint32_t address) { return address >> 17; }

 private:
  static constexpr unsigned kFirstGroup = 2;
  static constexpr unsigned kLastGroup = 7;

  uint32_t take(uint64_t bytes, std::vector<unsigned>& taken) {
    unsigned best = 0;
    for (unsigned group = kFirstGroup; group <= kLastGroup; ++group) {
      if (std::find(taken.begin(), taken.end(), group) != taken.end()) continue;
      if (!best || used_[group] < used_[best]) best = group;
    }
    taken.push_back(best);
    uint64_t offset = (used_[best] + 63) / 64 * 64;
    used_[best] = offset + bytes;
    if (used_[best] > group_bytes_) fits_ = false;
    return static_cast<uint32_t>((static_cast<uint64_t>(best) << 17) + offset);
  }

  uint64_t group_bytes_;
  std::map<unsigned, uint64_t> used_;
  bool fits_ = true;
};

// One encoder layer's GEMMs. With shared_groups each GEMM's X, residual and
// Y sit back to back in one group, otherwise in three different groups.
void perf_layer(Env& env, bool shared_groups) {
  bring_up(env);
  env.mem.settings = MemSettings();
  env.mem.settings.read_latency_min = env.mem.settings.read_latency_max = 200;
  env.mem.settings.write_latency_min = env.mem.settings.write_latency_max = 200;
  env.mem.settings.ar_stall = env.mem.settings.aw_stall = env.mem.settings.w_stall = 0;
  env.mem.settings.r_gap = env.mem.settings.b_gap = 0;
  env.lite_gap = 0;
  Layout layout;
  const unsigned seq = 64, hidden = 256, ffn = 1024;

  // the six projection and feed-forward GEMMs of one layer
  std::vector<GemmCase> cases = {
      shaped_gemm(env, seq, hidden, hidden, false, false), shaped_gemm(env, seq, hidden, hidden, false, false),
      shaped_gemm(env, seq, hidden, hidden, false, false), shaped_gemm(env, seq, hidden, hidden, false, true),
      shaped_gemm(env, seq, hidden, ffn, true, false),     shaped_gemm(env, seq, ffn, hidden, false, true),
  };
  unsigned forced = static_cast<unsigned>(plusarg_u64(env.context(), "stage_blocks", 0));
  for (auto& c : cases) c.blocks_per_stage = forced ? forced : 4;
  std::vector<Instr> program;
  load_gelu(env, layout);
  program.push_back(instr_load_param(layout.gelu_mem, kParamGelu, 256));
  std::vector<PlacedGemm> placed;
  uint32_t spad = kSpadActBase;
  GroupPlanner planner(env.build);
  for (const auto& c : cases) {
    SpadPlace place = shared_groups ? packed_place(c, spad) : planner.place(c);
    std::printf("GEMM K %u N %u: X group %u, Y group %u", c.k, c.n, GroupPlanner::group_of(place.x),
                GroupPlanner::group_of(place.y));
    if (c.residual) std::printf(", residual group %u", GroupPlanner::group_of(place.residual));
    std::printf("\n");
    placed.push_back(place_gemm_at(env.build, env.both, layout.inputs, layout.weights, layout.outputs, c, place, program));
    spad += 0x10000;
  }
  if (!env.report().check(planner.fits(), "the layer's tensors do not fit the activation groups")) return;
  program.push_back(instr_end());
  Job job = queue(env, layout, 0x10000, seq, program);
  job.gemms = placed;

  uint32_t busy = env.read(kRegArrayBusy);
  uint32_t gemm = env.read(kRegGemmCycles);
  uint32_t active = env.read(kRegJobCycles);
  env.ring_doorbell();
  env.wait_idle(2000000);
  busy = env.read(kRegArrayBusy) - busy;
  gemm = env.read(kRegGemmCycles) - gemm;
  active = env.read(kRegJobCycles) - active;
  env.run_model();
  env.report().check_eq(env.results.at(0).status, kStatusOk, "layer job status");
  double fraction = gemm ? static_cast<double>(busy) / gemm : 0.0;
  std::printf("layer GEMMs, %s groups: %u cycles with a real row, %u GEMM cycles, %u job cycles, busy %.1f%% (target 85%%)\n",
              shared_groups ? "shared" : "separate", busy, gemm, active, 100.0 * fraction);
  std::printf("real rows by the model: %" PRIu64 "\n", env.model.array_rows());
  env.report().check_eq(busy, env.model.array_rows(), "ARRAY_BUSY against the real rows of the six GEMMs");
  env.report().check(busy <= gemm && gemm <= active, "ARRAY_BUSY <= GEMM_CYCLES <= JOB_CYCLES");
  env.report().check(fraction >= 0.85, "array busy %.1f%% of GEMM cycles, below the 85%% target", 100.0 * fraction);
  finish_checks(env);
  unsigned counter = 0;
  dump_job(env, job, counter);
}

uint64_t y_bytes(const PlacedGemm& placed) { return static_cast<uint64_t>(placed.gemm.seq) * placed.y_pitch_mem; }

void test_abort(Env& env) {
  bring_up(env);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  Job victim = gemm_job(env, layout, 0x12000, {shaped_gemm(env, 64, 8 * unit, 4 * unit, false, false)});
  Job next = gemm_job(env, layout, 0x12001, {shaped_gemm(env, 16, 2 * unit, unit, true, false)});
  env.ring_doorbell();
  uint64_t start = env.now();
  while (env.running() && env.mem.outstanding() < 3 && env.now() - start < 200000) env.cycle();
  env.idle(env.random().below(300));
  uint32_t faults = env.read(kRegFaultCount);
  env.report().check(env.read(kRegStatus) & kStatusBusy, "BUSY before the abort");
  env.write(kRegCtrl, kCtrlEnable | kCtrlAbort);
  uint64_t aborted = env.now();
  env.report().check_eq(env.read(kRegCtrl), kCtrlEnable, "CTRL after the abort, ABORT reads zero");
  env.wait_idle(800000);

  // the victim's output may have landed in part, but never after the abort
  const PlacedGemm& placed = victim.gemms.back();
  env.model.dont_care.fill(placed.y_mem, 1, y_bytes(placed));
  for (const WriteAddress& write : env.writes) {
    bool victim_y = write.address >= placed.y_mem && write.address < placed.y_mem + y_bytes(placed);
    env.report().check(!(victim_y && write.cycle > aborted + 1), "STORE address 0x%" PRIx64 " of the aborted job issued at %" PRIu64
                       ", after the abort at %" PRIu64, write.address, write.cycle, aborted);
  }

  env.run_model([&](unsigned slot) {
    JobScript script;
    if (slot == victim.slot) script.abort_attempt = 0;
    return script;
  });
  env.report().check_eq(env.results.at(0).status, kStatusAborted, "aborted job status");
  env.report().check_eq(env.results.at(1).status, kStatusOk, "job after the abort");
  env.report().check_eq(env.read(kRegFaultCount), faults, "FAULT_COUNT after the abort");
  env.report().check(env.fault_windows.empty(), "fault interrupt after a software abort");
  finish_checks(env);
  unsigned counter = 0;
  dump_job(env, next, counter);
}

void test_watchdog(Env& env) {
  bring_up(env);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  const uint32_t limit = 1000;
  env.write(kRegWatchdog, limit);
  auto slow_job = [&](uint32_t tag) { return gemm_job(env, layout, tag, {shaped_gemm(env, 64, 8 * unit, 4 * unit, false, false)}); };
  auto timed_out = [&](const Job& job, unsigned attempts) {
    const PlacedGemm& placed = job.gemms.back();
    env.model.dont_care.fill(placed.y_mem, 1, y_bytes(placed));
    env.run_model([&](unsigned slot) {
      JobScript script;
      for (unsigned attempt = 0; slot == job.slot && attempt < attempts; ++attempt) {
        script.injections.push_back({attempt, index_of(job, kOpGemm), kEvWatchdog, kUnitErrmgr, 0});
      }
      return script;
    });
  };

  // three attempts under the default RETRY_LIMIT of 2
  Job retried = slow_job(0x13000);
  size_t reads_before = env.mem.read_addresses.size();
  env.ring_doorbell();
  env.wait_idle(800000);

  // The first attempt begins with the descriptor fetch, whose read address
  // is the first sign of it on the pins. The doorbell's write response may
  // come several cycles later.
  uint64_t fetch = 0;
  for (size_t i = reads_before; i < env.mem.read_addresses.size() && !fetch; ++i) {
    const ReadAddress& read = env.mem.read_addresses[i];
    if (read.id == 0 && read.address == env.slot_address(retried.slot)) fetch = read.presented;
  }
  env.report().check(fetch != 0, "no descriptor fetch of the job past the watchdog");
  timed_out(retried, 3);
  env.report().check_eq(env.results.at(0).status, kStatusFailed, "job past the watchdog, RETRY_LIMIT 2");
  env.report().check_eq(env.results.at(0).retries, 2, "retries past the watchdog");
  if (env.report().check(env.fault_windows.size() == 3, "fault interrupt seen %zu times, expected 3", env.fault_windows.size())) {
    uint64_t previous = fetch;
    for (const auto& window : env.fault_windows) {
      uint64_t gap = window.posted - previous;
      std::printf("watchdog fault posted %" PRIu64 " cycles after the previous attempt began\n", gap);
      env.report().check(gap >= limit && gap <= limit + kFaultBound, "watchdog of %u cycles fired after %" PRIu64, limit, gap);
      previous = window.quiet;
    }
  }

  // no retry at all
  env.write(kRegRetryLimit, 0);
  env.model.set_retry_limit(0);
  Job single = slow_job(0x13001);
  env.ring_doorbell();
  env.wait_idle(800000);
  timed_out(single, 1);
  env.report().check_eq(env.results.at(1).status, kStatusFailed, "job past the watchdog, RETRY_LIMIT 0");
  env.report().check_eq(env.results.at(1).retries, 0, "retries with RETRY_LIMIT 0");

  // the watchdog off again
  env.write(kRegWatchdog, 0);
  env.write(kRegRetryLimit, 2);
  env.model.set_retry_limit(2);
  Job last = slow_job(0x13002);
  env.ring_doorbell();
  env.wait_idle(800000);
  env.run_model();
  env.report().check_eq(env.results.at(2).status, kStatusOk, "job with the watchdog off");
  finish_checks(env);
  check_fault_windows(env);
  unsigned counter = 0;
  dump_job(env, last, counter);
}

// Runs until irq_done has risen rises times more or the limit has passed,
// clearing DONE after each rise as software would.
void run_clearing_done(Env& env, size_t rises, uint64_t limit) {
  size_t target = env.done_rises.size() + rises;
  size_t cleared = env.done_rises.size();
  uint64_t start = env.now();
  while (env.running() && env.now() - start < limit) {
    env.cycle();
    if (env.done_rises.size() > cleared && !env.lite_busy()) {
      env.start_write(kRegIrqStatus, 1);
      ++cleared;
    }
    if (env.done_rises.size() >= target && !env.lite_busy()) break;
  }
}

// Queues END-only jobs; each one's record response is logged by the Env.
void queue_empty_jobs(Env& env, Layout& layout, uint32_t& tag, unsigned count) {
  for (unsigned i = 0; i < count; ++i) queue(env, layout, tag++, 8 + i, {instr_end()});
  env.ring_doorbell();
}

void test_coalescing(Env& env) {
  bring_up(env, 32);
  Layout layout;
  uint32_t tag = 0x14000;
  const uint64_t bound = 64;
  auto idle_after = [&](uint64_t cycles) {
    env.wait_idle(200000);
    env.idle(cycles);
  };

  // every fourth completion
  env.write(kRegCoalCount, 4);
  env.write(kRegIrqStatus, 3);
  size_t records = env.record_responses.size();
  size_t rises = env.done_rises.size();
  queue_empty_jobs(env, layout, tag, 8);
  run_clearing_done(env, 2, 100000);
  idle_after(500);
  if (env.report().check(env.record_responses.size() - records == 8, "8 records written, not %zu",
                         env.record_responses.size() - records) &&
      env.report().check(env.done_rises.size() - rises == 2, "irq_done rose %zu times for 8 completions with COAL_COUNT 4",
                         env.done_rises.size() - rises)) {
    for (unsigned n = 0; n < 2; ++n) {
      uint64_t fourth = env.record_responses[records + 4 * n + 3];
      uint64_t rise = env.done_rises[rises + n];
      env.report().check(rise > fourth && rise - fourth <= bound, "DONE %u rose at %" PRIu64 ", completion %u recorded at %" PRIu64,
                         n + 1, rise, 4 * n + 4, fourth);
      if (n == 0) env.report().check(rise < env.record_responses[records + 4], "DONE rose after the fifth completion");
    }
  }

  // COAL_COUNT 0 acts as 1
  env.write(kRegCoalCount, 0);
  records = env.record_responses.size();
  rises = env.done_rises.size();
  queue_empty_jobs(env, layout, tag, 1);
  run_clearing_done(env, 1, 50000);
  idle_after(200);
  uint64_t count_delay = 0;
  if (env.report().check(env.done_rises.size() - rises == 1 && env.record_responses.size() - records == 1,
                         "COAL_COUNT 0: %zu rises for %zu completions", env.done_rises.size() - rises,
                         env.record_responses.size() - records)) {
    count_delay = env.done_rises[rises] - env.record_responses[records];
    std::printf("completion to DONE by count: %" PRIu64 " cycles\n", count_delay);
    env.report().check(count_delay <= bound, "DONE %" PRIu64 " cycles after the completion", count_delay);
  }

  // The time-out is COAL_TIMEOUT + 1 cycles from the oldest completion, so
  // its delay must exceed the count's by that much, give or take the cycle
  // in which a reached count is seen.
  env.write(kRegCoalCount, 100);
  std::map<uint32_t, uint64_t> timeout_delay;
  for (uint32_t timeout : {40u, 41u, 300u}) {
    env.write(kRegCoalTimeout, timeout);
    records = env.record_responses.size();
    rises = env.done_rises.size();
    queue_empty_jobs(env, layout, tag, 1);
    run_clearing_done(env, 1, 50000);
    idle_after(200);
    if (!env.report().check(env.done_rises.size() - rises == 1, "COAL_TIMEOUT %u: irq_done rose %zu times", timeout,
                            env.done_rises.size() - rises)) {
      continue;
    }
    timeout_delay[timeout] = env.done_rises[rises] - env.record_responses[records];
    std::printf("completion to DONE with COAL_TIMEOUT %u: %" PRIu64 " cycles\n", timeout, timeout_delay[timeout]);
    env.report().check(timeout_delay[timeout] >= count_delay + timeout && timeout_delay[timeout] <= count_delay + timeout + 1,
                       "COAL_TIMEOUT %u: DONE %" PRIu64 " cycles after the completion, the count takes %" PRIu64, timeout,
                       timeout_delay[timeout], count_delay);
  }
  if (timeout_delay.size() == 3) {
    env.report().check_eq(timeout_delay[41] - timeout_delay[40], 1, "delay step from COAL_TIMEOUT 40 to 41");
    env.report().check_eq(timeout_delay[300] - timeout_delay[40], 260, "delay step from COAL_TIMEOUT 40 to 300");
  }

  // the oldest counted completion starts the time-out
  env.write(kRegCoalTimeout, 600);
  records = env.record_responses.size();
  rises = env.done_rises.size();
  queue_empty_jobs(env, layout, tag, 2);
  run_clearing_done(env, 1, 50000);
  idle_after(1000);
  if (env.report().check(env.done_rises.size() - rises == 1 && env.record_responses.size() - records == 2,
                         "two completions under COAL_TIMEOUT 600: %zu rises, %zu records", env.done_rises.size() - rises,
                         env.record_responses.size() - records) &&
      timeout_delay.count(300)) {
    uint64_t delay = env.done_rises[rises] - env.record_responses[records];
    uint64_t second = env.record_responses[records + 1] - env.record_responses[records];
    std::printf("second completion %" PRIu64 " cycles after the first, DONE after %" PRIu64 "\n", second, delay);
    env.report().check(second < 600, "second completion within the time-out (%" PRIu64 " cycles)", second);
    env.report().check_eq(delay, timeout_delay[300] + 300, "DONE from the oldest of two completions, COAL_TIMEOUT 600");
  }

  // setting DONE restarted the count, so two more completions do not reach 3
  env.write(kRegCoalTimeout, 0);
  env.write(kRegCoalCount, 3);
  rises = env.done_rises.size();
  queue_empty_jobs(env, layout, tag, 2);
  idle_after(500);
  env.report().check_eq(env.done_rises.size() - rises, 0, "irq_done rises after 2 of 3 completions");
  env.report().check_eq(env.read(kRegIrqStatus) & 1, 0, "IRQ_STATUS.DONE after 2 of 3 completions");
  queue_empty_jobs(env, layout, tag, 1);
  idle_after(300);
  env.report().check_eq(env.done_rises.size() - rises, 1, "irq_done rises after the third completion");

  // write one to clear, with the enable gating the pin
  env.report().check_eq(env.read(kRegIrqStatus), 1, "IRQ_STATUS with DONE set");
  env.write(kRegIrqStatus, 0);
  env.report().check_eq(env.read(kRegIrqStatus), 1, "IRQ_STATUS after writing zero");
  env.write(kRegIrqStatus, 2);
  env.report().check_eq(env.read(kRegIrqStatus), 1, "IRQ_STATUS after writing FAULT only");
  env.write(kRegIrqEnable, 2);
  env.idle(2);
  env.report().check(!env.dut()->irq_done, "irq_done with IRQ_ENABLE.DONE clear");
  env.write(kRegIrqEnable, 3);
  env.idle(2);
  env.report().check(env.dut()->irq_done, "irq_done with IRQ_ENABLE.DONE set again");
  env.write(kRegIrqStatus, 1);
  env.report().check_eq(env.read(kRegIrqStatus), 0, "IRQ_STATUS after writing one to DONE");
  env.idle(2);
  env.report().check(!env.dut()->irq_done, "irq_done after DONE was cleared");

  env.run_model();
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "empty job status");
  finish_checks(env);
}

void test_record_err(Env& env) {
  bring_up(env);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  Job job = gemm_job(env, layout, 0x15000, {shaped_gemm(env, 16, 2 * unit, unit, false, false)});
  uint64_t record = env.slot_address(job.slot) + kRecordOffset;
  env.mem.error_rules.push_back({true, record, record + 32, 4, -1, 2, 1});
  Job next = gemm_job(env, layout, 0x15001, {shaped_gemm(env, 16, unit, unit, false, true)});
  env.ring_doorbell();
  env.wait_idle(400000);
  env.idle(200);

  uint32_t status = env.read(kRegStatus);
  env.report().check(status & kStatusHalted, "HALTED after the record error (STATUS 0x%x)", status);
  env.report().check_eq(env.read(kRegRingHead), next.slot, "RING_HEAD after the record error");
  env.report().check_eq(env.read(kRegLastStatus) & 0xff, kStatusEngineFault, "LAST_STATUS status after the record error");
  env.report().check_eq(env.read(kRegLastTag), job.tag, "LAST_TAG after the record error");
  env.report().check(!(status & kStatusBusy), "BUSY while halted (STATUS 0x%x), a job was accepted after the halt", status);
  uint32_t count = env.read(kRegFaultCount);
  if (env.report().check(count >= 1, "no fault logged for the record error")) {
    FaultEntry entry = env.read_fault(count - 1);
    env.report().check(entry.valid && entry.code == kEvRecordErr && entry.fault_class == 4 && entry.unit == kUnitCmdq &&
                           entry.address == record && entry.job == job.tag && entry.secondary && entry.attempt == 1,
                       "RECORD_ERR entry: got valid %d code 0x%02x class %u unit %u address 0x%" PRIx64
                       " job 0x%x secondary %d attempt %u, expected code 0x41 class 4 unit 1 address 0x%" PRIx64
                       " job 0x%x, secondary as a retirement fault, attempt 1",
                       entry.valid, entry.code, entry.fault_class, entry.unit, entry.address, entry.job, entry.secondary,
                       entry.attempt, record, job.tag);
  }
  env.run_model([&](unsigned slot) {
    JobScript script;
    script.record_error = slot == job.slot;
    return script;
  });
  env.report().check(env.results.size() == 1 && env.model.halted(), "the model stopped at the record error");
  env.check_registers();

  // the queued job runs after the engine reset
  env.write(kRegCtrl, kCtrlEnable | kCtrlEngineReset);
  env.model.engine_reset();
  uint64_t start = env.now();
  while (env.running() && (env.read(kRegStatus) & kStatusResetting) && env.now() - start < 100000) env.idle(64);
  status = env.read(kRegStatus);
  env.report().check(!(status & kStatusResetting), "RESETTING still set %" PRIu64 " cycles after the engine reset", env.now() - start);
  env.report().check(!(status & kStatusHalted), "HALTED clear after the engine reset");
  env.wait_idle(400000);
  env.run_model();
  env.report().check_eq(env.results.back().status, kStatusOk, "job after the engine reset");
  finish_checks(env);
  check_fault_windows(env);
  unsigned counter = 0;
  dump_job(env, next, counter);
}

void test_retry_exhaust(Env& env) {
  bring_up(env);
  const unsigned limit = 3;
  env.write(kRegRetryLimit, limit);
  env.model.set_retry_limit(limit);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  Job job = gemm_job(env, layout, 0x16000, {shaped_gemm(env, 16, 2 * unit, unit, false, false)});
  uint64_t x_mem = job.program[0].word[1] | (static_cast<uint64_t>(job.program[0].word[2] & 0xff) << 32);
  env.mem.error_rules.push_back({false, x_mem, x_mem + kBeatBytes, 1, -1, 2, -1});
  Job next = gemm_job(env, layout, 0x16001, {shaped_gemm(env, 16, unit, unit, false, false)});
  env.ring_doorbell();
  env.wait_idle(800000);

  if (!env.report().check(env.mem.errors.size() == limit + 1, "%zu error responses given, expected one an attempt",
                          env.mem.errors.size())) {
    return;
  }
  env.run_model([&](unsigned slot) {
    JobScript script;
    for (unsigned attempt = 0; slot == job.slot && attempt <= limit; ++attempt) {
      script.injections.push_back({attempt, index_of(job, kOpLoad), kEvRdSlverr, kUnitDma, env.mem.errors[attempt].address});
    }
    return script;
  });
  env.report().check_eq(env.results.at(0).status, kStatusFailed, "job with a persistent SLVERR");
  env.report().check_eq(env.results.at(0).retries, limit, "retries with a persistent SLVERR");
  env.report().check_eq(env.results.at(1).status, kStatusOk, "job after the failed one");
  finish_checks(env);
  check_fault_windows(env);
  unsigned counter = 0;
  dump_job(env, next, counter);
}

void test_perf_layer(Env& env) { perf_layer(env, false); }

void test_perf_layer_shared(Env& env) { perf_layer(env, true); }

void test_ring_control(Env& env) {
  bring_up(env);
  Layout layout;
  env.write(kRegCtrl, kCtrlEnable | kCtrlAbort);
  env.report().check_eq(env.read(kRegStatus) & (kStatusBusy | kStatusHalted), 0, "ABORT with no job is ignored");
  env.write(kRegRingTail, 16);
  env.report().check_eq(env.read(kRegRingTail), 0, "tail at or past RING_SIZE is ignored");
  env.write(kRegRingSize, 8);
  env.report().check_eq(env.read(kRegRingSize), 16, "RING_SIZE is held while ENABLE is set");
  env.write(kRegCoalCount, 3);
  env.write(kRegIrqStatus, 3);
  for (unsigned job = 0; job < 6; ++job) {
    queue(env, layout, 0x11000 + job, 8 + job, {instr_end()});
    env.ring_doorbell();
    env.wait_idle(100000);
    env.idle(20);
    bool done = env.read(kRegIrqStatus) & 1;
    env.report().check(done == (job % 3 == 2), "IRQ_STATUS.DONE after completion %u is %d", job + 1, done);
    env.report().check(env.dut()->irq_done == done, "irq_done follows DONE after completion %u", job + 1);
    if (done) env.write(kRegIrqStatus, 1);
  }
  env.run_model();
  finish_checks(env);
}

#include "sched_cases.cpp"

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  auto dut = std::make_unique<Vsmn_npu_top>(context.get());
  Report report(context.get(), "top");
  Env env(context.get(), dut.get(), &report);

  static std::map<std::string, std::function<void(Env&)>> tests = {
      {"gemm_random", test_gemm_random},   {"gemm_boundary", test_gemm_boundary}, {"store_load", test_store_load},
      {"late_slverr", test_late_slverr},   {"reset_random", test_reset_random},   {"reset_traffic", test_reset_traffic},
      {"ecc_double", test_ecc_double},     {"ecc_single", test_ecc_single},       {"crc_mismatch", test_crc_mismatch},
      {"slverr_read", test_slverr_read},   {"nofit", test_nofit},                 {"malformed", test_malformed},
      {"engine_reset", test_engine_reset}, {"axi_timeout", test_axi_timeout},     {"end_decerr", test_end_decerr},
      {"bias_latch", test_bias_latch},     {"perf_layer", test_perf_layer},       {"ring_control", test_ring_control},
      {"perf_layer_shared", test_perf_layer_shared}, {"abort", test_abort},             {"watchdog", test_watchdog},
      {"coalescing", test_coalescing},     {"record_err", test_record_err},       {"retry_exhaust", test_retry_exhaust},
      {"sched_spill", test_sched_spill},   {"sched_waw", test_sched_waw},         {"sched_full", test_sched_full},
  };

  tests.insert(case_table().begin(), case_table().end());

  // test names carry a prefix of the build, such as top_ or top_d256_
  std::string name = report.name();
  std::string key = plusarg_str(context.get(), "case", "");
  if (key.empty()) {
    for (const auto& entry : tests) {
      if (name.size() >= entry.first.size() && name.compare(name.size() - entry.first.size(), entry.first.size(), entry.first) == 0) {
        key = entry.first;
      }
    }
  }
  auto test = tests.find(key);
  if (test == tests.end()) {
    report.fail("no test case named in %s", name.c_str());
  } else {
    test->second(env);
    std::printf("cycles: %" PRIu64 "\n", env.now());
  }
  dut->final();
  return report.finish();
}
