#include <cinttypes>
#include <cstdio>
#include <set>
#include <vector>

#include "smn_cases.h"
#include "smn_fault_env.h"
#include "smn_psum.h"
#include "smn_trace.h"

namespace smn {
namespace {

using namespace fault;

// Fixed latencies and no stalls, so that jobs of the same shape run alike
// and only the planted rows move from one job to the next.
void steady_memory(Env& env) {
  MemSettings& settings = env.mem.settings;
  settings = MemSettings();
  settings.read_latency_min = settings.read_latency_max = 24;
  settings.write_latency_min = settings.write_latency_max = 24;
  settings.ar_stall = settings.aw_stall = settings.w_stall = 0;
  settings.r_gap = settings.b_gap = 0;
  settings.interleave = 0;
  env.lite_gap = 0;
}

// drops

// The accumulate step of the second tile and the drain of the first find
// parity errors in the same cycles. Whether a drain read meets an
// accumulate read in one cycle depends on where the second bank's planted
// rows begin, so each job starts them one row later until a job drops a
// fault. Every job is checked against the rules.
void test_psum_drop_phases(Env& env) {
  bring_up(env);
  env.model.build_all_steps();
  PsumBench bench(env);
  if (!bench.ready(env)) return;
  env.write(kRegIrqEnable, SMN_IRQ_FAULT);
  steady_memory(env);

  uint32_t tag = 0x3b000;
  uint32_t dropped = 0;
  unsigned jobs = 0;
  for (unsigned from = 0; from < 4 && !dropped && env.running(); ++from) {
    std::printf("job 0x%x: second bank from row %u\n", tag, from);
    Outcome out = overlap_job(env, bench, tag++, from, 0, 0, 0);
    dropped = out.dropped;
    ++jobs;
  }
  std::printf("%u jobs, %u faults dropped in the last\n", jobs, dropped);
  env.report().check(dropped > 0, "no job dropped a parity fault");

  unsigned unit = gemm_unit(env.build);
  gemm_job(env, bench.layout, tag, {make_gemm(env, 32, 2 * unit, 2 * unit)});
  env.ring_doorbell();
  env.wait_idle(400000);
  size_t first = env.results.size();
  env.run_model();
  if (env.report().check(env.results.size() == first + 1, "one clean job retired by the model")) {
    env.report().check_eq(env.results[first].status, kStatusOk, "job after the drop");
  }
  finish_checks(env);
  check_windows(env, kRecoveryBound);
}

// a full event queue

// A GEMM's stream meets double-bit errors in every word of the second K
// chunk of planted_rows rows, while the one-beat reads of an independent
// LOAD wait at the memory. Their SLVERR responses are let go once the first
// fault is posted, so the DMA presents an event in each of the cycles in
// which the scratchpad presents the words of the requests granted before
// the abort.
void queue_full(Env& env, unsigned held_rows, unsigned planted_rows) {
  bring_up(env);
  env.model.build_all_steps();
  steady_memory(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;
  env.mem.log_beats(true);
  // the held reads wait for the whole first K chunk
  env.write(kRegAxiTimeout, 20000);

  unsigned unit = gemm_unit(env.build);
  GemmCase gemm = make_gemm(env, kPsumRows, 4 * unit, unit);
  std::vector<Instr> program;
  PlacedGemm placed =
      place_gemm(env.build, env.both, layout.inputs, layout.weights, layout.outputs, gemm, kSpadActBase, program);
  std::vector<uint8_t> data(held_rows * 64);
  for (auto& byte : data) byte = static_cast<uint8_t>(env.random().next());
  uint64_t source = layout.inputs.take(data.size());
  env.poke(source, data.data(), data.size());
  uint64_t source_end = source + data.size();
  program.insert(program.begin() + 1, instr_load(source, 0x80000, 32, held_rows, 64, 32));
  program.push_back(instr_end());
  Job job = queue_program(env, layout, 0x3b100, kPsumRows, program);
  job.gemms = {placed};
  uint64_t x_mem = instr_memory(program[0]);
  uint64_t x_end = x_mem + static_cast<uint64_t>(kPsumRows) * placed.fields.x_pitch;

  // words in stream order, which is address order
  unsigned first_row = 4 + env.random().below(8);
  std::vector<uint32_t> words;
  for (unsigned row = first_row; row < first_row + planted_rows; ++row) {
    for (unsigned lane = 0; lane < env.build.pe_mults / 8; ++lane) {
      words.push_back(placed.fields.x_addr + row * placed.fields.x_pitch + env.build.pe_mults + 8 * lane);
    }
  }

  env.mem.error_rules.push_back({false, source, source_end, 1, -1, 2, -1});
  env.mem.hold_rules.push_back({false, source, source_end, 1, -1});
  size_t windows = env.fault_windows.size();
  size_t errors = env.mem.errors.size();
  uint32_t faults = env.read(kRegFaultCount);
  env.write(kRegFaultAck, faults);
  uint32_t lost = env.read(kRegFaultLost);
  uint32_t dropped = env.read(kRegFaultDropped);
  uint64_t waits = top_trace().event_waits;
  env.ring_doorbell();

  if (!run_until(env, [&] { return env.mem.last_beat_cycle(x_end - kBeatBytes, x_end) != 0; }, 100000, "X loaded")) {
    return;
  }
  env.idle(20);
  env.report().check_eq(env.mem.held_addresses.size(), held_rows, "reads held when the errors are planted");
  env.mem.error_rules.clear();
  for (uint32_t word : words) rams.flip_double(word);
  if (!run_until(env, [&] { return env.fault_windows.size() > windows; }, 20000, "first fault posted")) return;
  uint64_t posted = env.now();
  env.mem.release_held();
  env.mem.hold_rules.clear();
  env.wait_idle(400000);

  size_t answered = env.mem.errors.size() - errors;
  env.report().check_eq(answered, held_rows, "SLVERR responses given");
  std::vector<uint64_t> bursts;
  for (size_t i = errors; i < env.mem.errors.size(); ++i) {
    bursts.push_back(env.mem.errors[i].address);
    env.report().check(env.mem.errors[i].cycle > posted, "an SLVERR response came before the first fault was posted");
  }
  uint64_t spread = answered ? env.mem.errors.back().cycle - env.mem.errors[errors].cycle : 0;
  std::printf("first fault posted at cycle %" PRIu64 ", %zu SLVERR responses over %" PRIu64 " cycles\n", posted,
              answered, spread);
  uint64_t full = top_trace().event_waits - waits;
  std::printf("an event waited at a full error-manager queue in %" PRIu64 " cycles\n", full);
  env.report().check(full > 0, "the error manager's queue was never full");

  // The words of the requests granted before the abort are logged in
  // stream order and the SLVERR responses in the order they came, the two
  // lists interleaved. Only the newest 16 entries can be read.
  uint32_t logged = env.read(kRegFaultCount) - faults;
  uint32_t lost_now = env.read(kRegFaultLost) - lost;
  env.report().check_eq(env.read(kRegFaultDropped) - dropped, 0, "FAULT_DROPPED");
  env.report().check_eq(lost_now, logged > 16 ? logged - 16 : 0, "FAULT_LOST against FAULT_COUNT");
  unsigned reported = logged >= answered ? logged - static_cast<unsigned>(answered) : 0;
  std::printf("%zu double-bit words planted in %u rows from row %u: %u logged, %u lost, %u of them words\n",
              words.size(), planted_rows, first_row, logged, lost_now, reported);
  env.report().check(reported >= 1 && reported <= words.size(), "%u double-bit words reported of %zu planted", reported,
                     words.size());
  std::vector<FaultEntry> log = entries_since(env, faults);
  for (const FaultEntry& entry : log) print_entry(entry);
  size_t visible = log.size();
  size_t next_word = reported;
  size_t next_burst = bursts.size();
  for (size_t i = visible; i-- > 0;) {
    const FaultEntry& entry = log[i];
    bool first = logged <= 16 && i == 0;
    bool common = entry.valid && entry.fault_class == 2 && entry.attempt == 1 && entry.job == job.tag &&
                  entry.secondary == !first;
    bool word = entry.code == kEvEccDouble && entry.unit == kUnitArray && next_word > 0 &&
                entry.address == words[next_word - 1];
    bool burst = !word && entry.code == kEvRdSlverr && entry.unit == kUnitDma && next_burst > 0 &&
                 entry.address == bursts[next_burst - 1];
    if (word) --next_word;
    if (burst) --next_burst;
    env.report().check(common && (word || burst), "log entry %zu is out of order or not a planted fault", i);
  }
  if (logged <= 16) {
    env.report().check(next_word == 0 && next_burst == 0, "%zu words and %zu responses were not logged", next_word,
                       next_burst);
  }

  // the first word starts the drain; more than eight words leave the
  // rewrite incomplete, so the job fails with no retry
  bool complete = reported <= 8;
  if (!complete) env.model.set_retry_limit(0);
  size_t first = env.results.size();
  run_model_with(env, job.slot, {0, index_of(job, kOpGemm), kEvEccDouble, kUnitArray, words.front()});
  env.model.set_retry_limit(2);
  if (env.report().check(env.results.size() == first + 1, "one job retired by the model")) {
    env.report().check_eq(env.results[first].status, complete ? kStatusOk : kStatusFailed, "job status");
    env.report().check_eq(env.results[first].retries, complete ? 1 : 0, "job retries");
  }
  env.compare_memory();
  check_counters(env);

  // the same X again replaces every word left with its error
  gemm_job(env, layout, 0x3b101, {make_gemm(env, kPsumRows, 4 * unit, unit)});
  env.ring_doorbell();
  env.wait_idle(400000);
  first = env.results.size();
  env.run_model();
  if (env.report().check(env.results.size() == first + 1, "one clean job retired by the model")) {
    env.report().check_eq(env.results[first].status, kStatusOk, "job after the burst");
  }
  finish_checks(env);
  check_windows(env, kRecoveryBound);
}

void test_queue_full_slverr(Env& env) { queue_full(env, 24, 16); }

const CaseEntry kPsumDropPhases("psum_drop_phases", test_psum_drop_phases);
const CaseEntry kQueueFullSlverr("queue_full_slverr", test_queue_full_slverr);

}  // namespace
}  // namespace smn
