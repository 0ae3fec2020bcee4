#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <iterator>
#include <map>
#include <set>

#include "smn_cases.h"
#include "smn_fault_env.h"
#include "smn_grants.h"

namespace smn {
namespace {

using namespace fault;

// A double-bit error in the weight half that is being filled while the array
// computes from the other half.
void test_ecc_prefetch(Env& env) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;

  unsigned unit = gemm_unit(env.build);
  unsigned k = std::max(1u, 1024 / unit) * unit;
  unsigned blocks = 4;
  GemmCase c = make_gemm(env, 64, k, blocks * env.build.num_pe, 1);
  Job job = gemm_job(env, layout, 0x21000, {c});
  const PlacedGemm& placed = job.gemms[0];
  uint64_t block = block_bytes(env.build, k);
  uint64_t third = placed.weight_addr + 2 * block;
  env.mem.hold_rules.push_back({false, third, third + block, 2, -1});
  env.mem.log_beats(true);
  uint32_t busy_start = env.read(kRegArrayBusy);
  size_t held = env.mem.held_addresses.size();
  env.ring_doorbell();

  // the third block goes to weight half 0 once the first block is done
  if (!run_until(env, [&] { return env.mem.held_addresses.size() > held; }, 400000, "third weight block requested")) return;
  std::vector<size_t> half = rams.group_instances(0);
  std::vector<uint64_t> before = rams.read_words(half);
  env.mem.hold_rules.clear();
  env.mem.release_held();
  if (!run_until(env, [&] { return env.mem.beat_cycles(third, third + block).size() >= block / kBeatBytes; }, 400000,
                 "third weight block delivered")) {
    return;
  }

  std::vector<uint32_t> written;
  size_t previous = 0;
  uint64_t payload_words = weight_payload_bytes(env.build, k) / 8;
  for (unsigned poll = 0; poll < 256 && env.running(); ++poll) {
    env.idle(16);
    std::vector<uint64_t> after = rams.read_words(half);
    std::set<uint32_t> words;
    for (size_t i = 0; i < after.size(); ++i) {
      if (after[i] != before[i]) {
        words.insert(rams.address_of(half[i / env.build.spad_depth], static_cast<unsigned>(i % env.build.spad_depth)));
      }
    }
    written.assign(words.begin(), words.end());
    if (written.size() >= payload_words * 9 / 10 && written.size() == previous) break;
    previous = written.size();
  }
  if (!env.report().check(written.size() >= payload_words * 9 / 10,
                          "third block: %zu words of weight half 0 changed, the payload has %" PRIu64, written.size(),
                          payload_words)) {
    return;
  }

  uint32_t target = written[written.size() / 4 + env.random().below(static_cast<uint32_t>(written.size() / 2))];
  rams.flip_double(target);
  uint64_t flipped = env.now();
  uint32_t rows = env.read(kRegArrayBusy) - busy_start;
  uint64_t block_rows = static_cast<uint64_t>(c.seq) * (k / env.build.pe_mults);
  std::printf("double-bit error at scratchpad 0x%05x, cycle %" PRIu64 ", after %u array rows (%" PRIu64 " a block)\n",
              target, flipped, rows, block_rows);
  env.report().check(rows >= block_rows && rows < 2 * block_rows,
                     "the flip did not fall while the array computed the second block: %u rows done, %" PRIu64 " a block",
                     rows, block_rows);

  uint32_t faults = env.read(kRegFaultCount);
  env.wait_idle(800000);
  expect_entries(env, faults, {{kEvEccDouble, kUnitArray, target, false, 1, job.tag}}, "double-bit error in weight half 0");
  gemm_job(env, layout, 0x21001, {make_gemm(env, 16, 2 * unit, 2 * unit)});
  env.ring_doorbell();
  env.wait_idle(400000);

  int gemm = index_of(job, kOpGemm);
  run_model_with(env, job.slot, {0, gemm, kEvEccDouble, kUnitArray, target});
  env.report().check_eq(env.results.at(1).status, kStatusOk, "job with the double-bit error in the weight half");
  env.report().check_eq(env.results.at(1).retries, 1, "retries of the job with the double-bit error");
  env.report().check_eq(env.results.at(2).status, kStatusOk, "job after it");
  finish_checks(env);
  check_windows(env, kRecoveryBound);
}

// One-beat ranges strictly inside a tensor, so bursts at both ends are free.
uint64_t beat_inside(Env& env, uint64_t base, uint64_t bytes, uint64_t skip_beats) {
  uint64_t beats = bytes / kBeatBytes;
  return base + kBeatBytes * (skip_beats + env.random().below(static_cast<uint32_t>(beats - 2 * skip_beats)));
}

// SLVERR on the last beat of a read burst and on a write response, each
// arriving while a software abort or another fault drains the engine.
void test_slverr_drain(Env& env) {
  bring_up(env);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  std::map<unsigned, JobScript> scripts;
  auto new_job = [&](uint32_t tag) { return gemm_job(env, layout, tag, {make_gemm(env, 64, 4 * unit, 2 * unit)}); };
  auto x_bytes = [&](const Job& job) { return static_cast<uint64_t>(job.seq) * job.gemms[0].fields.x_pitch; };

  auto software_abort = [&](const Job& job, bool write, uint64_t target) {
    unsigned id = write ? 3 : 1;
    env.mem.error_rules.push_back({write, target, target + kBeatBytes, static_cast<int>(id), -1, 2, 1});
    env.mem.hold_rules.push_back({write, target, target + kBeatBytes, static_cast<int>(id), 1});
    size_t held = env.mem.held_addresses.size();
    size_t errors = env.mem.errors.size();
    uint32_t faults = env.read(kRegFaultCount);
    env.ring_doorbell();
    if (!run_until(env, [&] { return env.mem.held_addresses.size() > held; }, 400000, "response held")) return;
    uint64_t burst = env.mem.held_addresses.back();
    env.idle(env.random().below(40));
    env.write(kRegCtrl, kCtrlEnable | kCtrlAbort);
    uint64_t aborted = env.now();
    size_t writes = env.writes.size();
    env.idle(100 + env.random().below(200));
    env.report().check(env.read(kRegStatus) & kStatusBusy, "software abort: the job retired with a response outstanding");
    env.mem.release_held();
    env.mem.hold_rules.clear();
    env.wait_idle(400000);

    const char* what = write ? "write SLVERR during a software abort" : "SLVERR on the last read beat during a software abort";
    if (env.report().check(env.mem.errors.size() == errors + 1, "%s: %zu error responses given", what,
                           env.mem.errors.size() - errors)) {
      env.report().check(env.mem.errors[errors].cycle > aborted, "%s: the error came before the abort", what);
    }
    expect_entries(env, faults, {{static_cast<uint8_t>(write ? kEvWrSlverr : kEvRdSlverr), kUnitDma, burst, true, 1, job.tag}},
                   what);
    for (size_t i = writes; i < env.writes.size(); ++i) {
      bool late = env.writes[i].id != 4 && env.writes[i].presented > aborted + 1;
      env.report().check(!late, "%s: write address 0x%" PRIx64 " on ID %u at %" PRIu64 " after the abort at %" PRIu64, what,
                         env.writes[i].address, env.writes[i].id, env.writes[i].cycle, aborted);
    }
    env.report().check_eq(env.mem.outstanding(), 0, "AXI transactions outstanding after the aborted job");
    scripts[job.slot].abort_attempt = 0;
  };

  auto fault_then_drain = [&](const Job& job, bool write, uint64_t first, uint64_t second) {
    unsigned id = write ? 3 : 1;
    int beat = write ? -1 : static_cast<int>(env.random().below(8));
    env.mem.error_rules.push_back({write, first, first + kBeatBytes, static_cast<int>(id), beat, 2, 1});
    env.mem.error_rules.push_back({write, second, second + kBeatBytes, static_cast<int>(id), -1, 2, 1});
    env.mem.hold_rules.push_back({write, first, first + kBeatBytes, static_cast<int>(id), 1});
    env.mem.hold_rules.push_back({write, second, second + kBeatBytes, static_cast<int>(id), 1});
    size_t held = env.mem.held_addresses.size();
    size_t windows = env.fault_windows.size();
    uint32_t faults = env.read(kRegFaultCount);
    env.ring_doorbell();
    if (!run_until(env, [&] { return env.mem.held_addresses.size() >= held + 2; }, 400000, "two responses held")) return;
    uint64_t burst_first = env.mem.held_addresses[held];
    uint64_t burst_second = env.mem.held_addresses[held + 1];
    std::printf("%s responses held for the bursts at 0x%" PRIx64 " and 0x%" PRIx64 "\n", write ? "write" : "read", burst_first,
                burst_second);
    env.mem.release_held(write, burst_first, burst_first + 1);
    if (!run_until(env, [&] { return env.fault_windows.size() > windows; }, 20000, "first error posted")) return;
    env.idle(20 + env.random().below(200));
    env.report().check(env.read(kRegStatus) & kStatusBusy, "the drain ended with a response outstanding");
    env.mem.release_held(write, burst_second, burst_second + 1);
    env.mem.hold_rules.clear();
    env.wait_idle(400000);

    uint8_t code = write ? kEvWrSlverr : kEvRdSlverr;
    expect_entries(env, faults, {{code, kUnitDma, burst_first, false, 1, job.tag}, {code, kUnitDma, burst_second, true, 1, job.tag}},
                   write ? "write SLVERR during the drain of another write SLVERR"
                         : "SLVERR on the last read beat during the drain of another read SLVERR");
    env.report().check_eq(env.mem.outstanding(), 0, "AXI transactions outstanding after the retried job");
    int instr = index_of(job, write ? kOpStore : kOpLoad);
    scripts[job.slot].injections.push_back({0, instr, code, kUnitDma, burst_first});
  };

  Job read_abort = new_job(0x22000);
  software_abort(read_abort, false, beat_inside(env, instr_memory(read_abort.program[0]), x_bytes(read_abort), 16));

  Job write_abort = new_job(0x22001);
  const PlacedGemm& stored = write_abort.gemms[0];
  env.model.dont_care.fill(stored.y_mem, 1, y_bytes(stored));
  software_abort(write_abort, true, beat_inside(env, stored.y_mem, y_bytes(stored), 16));

  // The second faulty beat lies 8 to 31 beats after the first, so no burst
  // holds both, and the bursts from the first to the second, which all wait
  // behind the held response, are at most the 32 allowed in flight.
  auto second_after = [&](uint64_t address) { return address + kBeatBytes * (8 + env.random().below(24)); };

  Job read_fault = new_job(0x22002);
  uint64_t x = instr_memory(read_fault.program[0]);
  uint64_t first = x + kBeatBytes * (8 + env.random().below(64));
  fault_then_drain(read_fault, false, first, second_after(first));

  Job write_fault = new_job(0x22003);
  uint64_t y = write_fault.gemms[0].y_mem;
  first = y + kBeatBytes * (8 + env.random().below(24));
  fault_then_drain(write_fault, true, first, second_after(first));

  gemm_job(env, layout, 0x22004, {make_gemm(env, 32, 2 * unit, 2 * unit)});
  env.ring_doorbell();
  env.wait_idle(400000);

  env.run_model([&](unsigned slot) { return scripts.count(slot) ? scripts[slot] : JobScript(); });
  const uint8_t expected[] = {kStatusAborted, kStatusAborted, kStatusOk, kStatusOk, kStatusOk};
  for (size_t i = 0; i < env.results.size() && i < 5; ++i) {
    env.report().check_eq(env.results[i].status, expected[i], "job status");
  }
  finish_checks(env);
  check_windows(env, kRecoveryBound);
}

// resets

// The memory keeps presenting its responses while rst_n is low, as an
// interconnect on another reset would, and drops them when rst_n rises.
void pulse_rst_n(Env& env, unsigned cycles) {
  Vsmn_npu_top* dut = env.dut();
  dut->rst_n = 0;
  dut->eval();
  std::string active = active_pins(dut, false);
  env.report().check(active.empty(), "%s high in the cycle rst_n falls, cycle %" PRIu64, active.c_str(), env.now());
  env.mem.in_reset = true;
  for (unsigned i = 0; i < cycles && env.running(); ++i) {
    env.cycle();
    active = active_pins(dut);
    env.report().check(active.empty(), "%s high %u cycles into rst_n, cycle %" PRIu64, active.c_str(), i + 1, env.now());
  }
  env.mem.in_reset = false;
  env.mem.reset();
  env.model.reset();
  env.fault_windows.clear();
  dut->rst_n = 1;
}

struct RegisterValue {
  uint32_t address;
  uint32_t value;
  const char* name;
};

const RegisterValue kResetValues[] = {
    {kRegId, SMN_ID_VALUE, "ID"},         {kRegCtrl, 0, "CTRL"},
    {kRegStatus, 0, "STATUS"},            {kRegRingBaseLo, 0, "RING_BASE_LO"},
    {kRegRingBaseHi, 0, "RING_BASE_HI"},  {kRegRingSize, 0, "RING_SIZE"},
    {kRegRingHead, 0, "RING_HEAD"},       {kRegRingTail, 0, "RING_TAIL"},
    {kRegRetryLimit, 2, "RETRY_LIMIT"},   {kRegWatchdog, 0, "WATCHDOG"},
    {kRegAxiTimeout, 4096, "AXI_TIMEOUT"}, {kRegIrqStatus, 0, "IRQ_STATUS"},
    {kRegIrqEnable, 0, "IRQ_ENABLE"},     {kRegCoalCount, 1, "COAL_COUNT"},
    {kRegLastStatus, 0, "LAST_STATUS"},   {kRegLastTag, 0, "LAST_TAG"},
    {kRegJobsDone, 0, "JOBS_DONE"},       {kRegSatTotal, 0, "SAT_TOTAL"},
    {kRegEccCorr, 0, "ECC_CORR"},         {kRegEccAddr, 0, "ECC_ADDR"},
    {kRegArrayBusy, 0, "ARRAY_BUSY"},     {kRegGemmCycles, 0, "GEMM_CYCLES"},
    {kRegJobCycles, 0, "JOB_CYCLES"},     {kRegFaultCount, 0, "FAULT_COUNT"},
    {kRegFaultSel, 0, "FAULT_SEL"},       {kRegFaultInfo, 0, "FAULT_INFO"},
    {kRegFaultAddrLo, 0, "FAULT_ADDR_LO"}, {kRegFaultAddrHi, 0, "FAULT_ADDR_HI"},
    {kRegFaultJob, 0, "FAULT_JOB"},       {0x098, 0, "FAULT_ACK"},
    {0x09c, 0, "FAULT_LOST"},             {0x0a0, 0, "FAULT_DROPPED"},
};

// two steps that keep reads and writes in flight together
Job traffic_job(Env& env, Layout& layout, uint32_t tag) {
  unsigned unit = gemm_unit(env.build);
  return gemm_job(env, layout, tag, {make_gemm(env, 64, 4 * unit, 4 * unit, 1), make_gemm(env, 64, 4 * unit, 8 * unit, 1)},
                  {kSpadActBase, 0x80000});
}

bool wait_reads_and_writes(Env& env) {
  return run_until(env, [&] { return env.mem.outstanding_reads() > 0 && env.mem.outstanding_writes() > 0; }, 400000,
                   "reads and writes outstanding together");
}

// a register read and write in flight, started in this cycle
void start_register_traffic(Env& env, uint32_t write_address, uint32_t data, uint32_t read_address) {
  env.start_write(write_address, data, 0xf, 0);
  env.start_read(read_address, 0);
}

void test_rst_n_traffic(Env& env) {
  bring_up(env);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  MemSettings normal = env.mem.settings;
  for (unsigned round = 0; round < 2 && env.running(); ++round) {
    env.mem.settings.write_latency_min = 150;
    env.mem.settings.write_latency_max = 400;
    Job victim = traffic_job(env, layout, 0x23000 + round);
    env.ring_doorbell();
    if (!wait_reads_and_writes(env)) return;
    env.idle(env.random().below(200));
    std::printf("rst_n at cycle %" PRIu64 " with %u reads and %u writes outstanding\n", env.now(),
                env.mem.outstanding_reads(), env.mem.outstanding_writes());
    for (const PlacedGemm& placed : victim.gemms) env.model.dont_care.fill(placed.y_mem, 1, y_bytes(placed));
    env.model.dont_care.fill(env.slot_address(victim.slot) + kRecordOffset, 1, 32);

    start_register_traffic(env, kRegWatchdog, 0x1234, kRegRingHead);
    env.cycle();
    pulse_rst_n(env, 4 + env.random().below(12));
    env.mem.settings = normal;

    // the first cycle after rst_n: a read and a write
    uint64_t released = env.now();
    start_register_traffic(env, kRegCoalTimeout, 55, kRegStatus);
    env.cycle();
    while (env.lite_busy() && env.running()) env.cycle();
    env.report().check(env.lite_read_accept_cycle() == released + 1 && env.lite_write_accept_cycle() == released + 1,
                       "register read and write not both accepted in the first cycle after rst_n (%" PRIu64 ", %" PRIu64
                       ", expected %" PRIu64 ")",
                       env.lite_read_accept_cycle(), env.lite_write_accept_cycle(), released + 1);
    env.report().check_eq(env.last_read(), 0, "STATUS read in the first cycle after rst_n");
    for (const RegisterValue& reg : kResetValues) {
      uint32_t value = env.read(reg.address);
      env.report().check(value == reg.value, "%s after rst_n: got 0x%x, expected 0x%x", reg.name, value, reg.value);
    }
    env.report().check_eq(env.read(kRegCoalTimeout), 55, "COAL_TIMEOUT written in the first cycle after rst_n");
    env.write(kRegCoalTimeout, 0);

    // the memory port stays idle through the sweep and with the ring off
    uint64_t start = env.now();
    bool idle = true;
    while (env.running() && env.now() - start < 3000) {
      env.cycle();
      idle = idle && !env.dut()->m_axi_arvalid && !env.dut()->m_axi_awvalid && !env.dut()->m_axi_wvalid;
    }
    env.report().check(idle, "the memory port was active after rst_n with no job");
    env.wait_sweep();
    env.setup_ring(kRingBase + 0x10000 * (round + 1), 8);
    gemm_job(env, layout, 0x23100 + round, {make_gemm(env, 24, 2 * unit, 2 * unit)});
    env.ring_doorbell();
    env.wait_idle(400000);
    env.run_model();
    env.report().check_eq(env.results.back().status, kStatusOk, "job after rst_n");
    env.compare_memory();
    env.check_registers();
    env.check_quiet();
  }
}

void test_engine_reset_traffic(Env& env) {
  bring_up(env);
  Layout layout;
  unsigned unit = gemm_unit(env.build);
  const RegisterValue kept[] = {
      {kRegRetryLimit, 3, "RETRY_LIMIT"}, {kRegAxiTimeout, 3000, "AXI_TIMEOUT"}, {kRegCoalCount, 2, "COAL_COUNT"},
      {kRegCoalTimeout, 77, "COAL_TIMEOUT"}, {kRegFaultSel, 5, "FAULT_SEL"},
  };
  for (const RegisterValue& reg : kept) env.write(reg.address, reg.value);
  env.model.set_retry_limit(3);

  gemm_job(env, layout, 0x24000, {make_gemm(env, 32, 2 * unit, 2 * unit)});
  env.ring_doorbell();
  env.wait_idle(400000);
  env.run_model();

  // reads and writes in flight, then the engine reset with a register read beside it
  env.mem.settings.write_latency_min = 150;
  env.mem.settings.write_latency_max = 400;
  Job victim = traffic_job(env, layout, 0x24001);
  // scratchpad the victim loaded, stored by the next job without a LOAD of its own
  uint64_t swept = layout.outputs.take(1024);
  Job after = queue_program(env, layout, 0x24002, 16,
                            {instr_store(swept, kSpadActBase, 512, 2, 512, 512), instr_end()});
  env.ring_doorbell();
  if (!wait_reads_and_writes(env)) return;
  env.idle(env.random().below(200));
  std::vector<uint32_t> counters_before;
  const uint32_t counters[] = {kRegJobsDone, kRegSatTotal, kRegArrayBusy, kRegGemmCycles, kRegJobCycles, kRegFaultCount};
  for (uint32_t reg : counters) counters_before.push_back(env.read(reg));
  std::printf("engine reset at cycle %" PRIu64 " with %u reads and %u writes outstanding\n", env.now(),
              env.mem.outstanding_reads(), env.mem.outstanding_writes());
  for (const PlacedGemm& placed : victim.gemms) env.model.dont_care.fill(placed.y_mem, 1, y_bytes(placed));

  start_register_traffic(env, kRegCtrl, kCtrlEnable | kCtrlEngineReset, kRegRetryLimit);
  size_t writes = env.writes.size();
  while (env.lite_busy() && env.running()) env.cycle();
  uint64_t requested = env.lite_write_accept_cycle();
  uint64_t answered = env.now();
  env.report().check_eq(env.last_read(), 3, "RETRY_LIMIT read beside the engine reset");
  env.mem.settings.write_latency_min = 4;
  env.mem.settings.write_latency_max = 40;
  run_until(env, [&] { return env.mem.outstanding() == 0; }, 20000, "the interrupted job's transactions complete");
  uint64_t drained = env.now();

  uint32_t status = env.read(kRegStatus);
  env.report().check(status & kStatusResetting, "RESETTING after the engine reset request (STATUS 0x%x)", status);
  unsigned polls = 0;
  bool id_ok = true;
  uint64_t start = env.now();
  while (env.running() && (status & kStatusResetting) && env.now() - start < 200000) {
    if (++polls % 8 == 0) id_ok = id_ok && env.read(kRegId) == SMN_ID_VALUE;
    status = env.read(kRegStatus);
  }
  uint64_t ended = env.now();
  start_register_traffic(env, kRegIrqStatus, 0, kRegRingHead);
  while (env.lite_busy() && env.running()) env.cycle();
  std::printf("engine reset: transactions done %" PRIu64 " cycles and RESETTING read clear %" PRIu64
              " cycles after the request, %u register polls\n",
              drained - requested, ended - requested, polls);
  env.report().check(!(status & kStatusResetting), "RESETTING still set %" PRIu64 " cycles after the request", ended - requested);
  env.report().check(status & kStatusSweepDone, "SWEEP_DONE clear when RESETTING cleared (STATUS 0x%x)", status);
  env.report().check(id_ok, "ID read wrong during the engine reset");
  env.report().check_eq(env.last_read(), after.slot, "RING_HEAD read in the first cycles after the engine reset");
  // as for a software abort, the gate is closed from the cycle after the register write's response
  for (size_t i = writes; i < env.writes.size(); ++i) {
    bool late = env.writes[i].presented > answered + 1 && env.writes[i].cycle <= ended && env.writes[i].id != 4;
    env.report().check(!late, "write address 0x%" PRIx64 " issued at %" PRIu64 " during the engine reset requested at %" PRIu64,
                       env.writes[i].address, env.writes[i].cycle, requested);
  }
  for (const RegisterValue& reg : kept) {
    uint32_t value = env.read(reg.address);
    env.report().check(value == reg.value, "%s after the engine reset: got 0x%x, expected 0x%x", reg.name, value, reg.value);
  }
  env.report().check_eq(env.read(kRegRingSize), 16, "RING_SIZE after the engine reset");
  env.report().check_eq(env.read(kRegRingBaseLo), static_cast<uint32_t>(kRingBase), "RING_BASE_LO after the engine reset");
  env.report().check_eq(env.read(kRegRingBaseHi), static_cast<uint32_t>(kRingBase >> 32), "RING_BASE_HI after the engine reset");
  env.report().check_eq(env.read(kRegRingTail), env.tail(), "RING_TAIL after the engine reset");
  env.report().check_eq(env.read(kRegIrqEnable), 3, "IRQ_ENABLE after the engine reset");
  env.report().check_eq(env.read(kRegCtrl), kCtrlEnable, "CTRL after the engine reset");
  for (size_t i = 0; i < counters_before.size(); ++i) {
    uint32_t value = env.read(counters[i]);
    env.report().check(value >= counters_before[i], "counter 0x%03x went back from %u to %u over the engine reset", counters[i],
                       counters_before[i], value);
  }
  env.wait_idle(400000);
  env.run_model([&](unsigned slot) {
    JobScript script;
    if (slot == victim.slot) script.engine_reset_attempt = 0;
    return script;
  });
  env.report().check_eq(env.results.at(1).status, kStatusEngineReset, "job retired by the engine reset");
  env.report().check_eq(env.results.at(2).status, kStatusOk, "job after the engine reset");
  finish_checks(env);

  // an orphaned read answered in the first cycles after the engine reset ends
  env.write(kRegAxiTimeout, 400);
  Job stuck = gemm_job(env, layout, 0x24003, {make_gemm(env, 16, 2 * unit, 2 * unit)});
  uint64_t x = instr_memory(stuck.program[0]);
  size_t held = env.mem.held_addresses.size();
  env.mem.hold_rules.push_back({false, x, x + 64, 1, 1});
  env.expect_orphans = true;
  env.ring_doorbell();
  start = env.now();
  // the reads behind the held one on its ID time out as well
  uint32_t halted = 0;
  while (env.running() && (halted & (kStatusHalted | kStatusBusy)) != kStatusHalted && env.now() - start < 100000) {
    env.idle(32);
    halted = env.read(kRegStatus);
  }
  if (!env.report().check(env.mem.held_addresses.size() == held + 1 && (halted & kStatusHalted),
                          "one read held until its time-out: STATUS 0x%x, %zu held", halted, env.mem.held_addresses.size() - held)) {
    return;
  }
  std::printf("engine halted by the time-out with %u transactions orphaned\n", env.mem.outstanding());
  uint64_t orphan = env.mem.held_addresses.back();
  run_model_with(env, stuck.slot, {0, index_of(stuck, kOpLoad), kEvAxiTimeout, kUnitDma, orphan});
  env.report().check_eq(env.results.back().status, kStatusEngineFault, "job with the timed-out read");
  gemm_job(env, layout, 0x24004, {make_gemm(env, 24, 2 * unit, 2 * unit)});
  env.ring_doorbell();

  env.lite_gap = 0;
  env.write(kRegCtrl, kCtrlEnable | kCtrlEngineReset);
  env.model.engine_reset();
  requested = env.lite_write_accept_cycle();
  do {
    status = env.read(kRegStatus);
  } while (env.running() && (status & kStatusResetting) && env.now() - requested < 200000);
  env.mem.release_held();
  env.mem.hold_rules.clear();
  uint64_t released = env.now();
  start_register_traffic(env, kRegFaultSel, 0, kRegStatus);
  while (env.lite_busy() && env.running()) env.cycle();
  env.lite_gap = 3;
  std::printf("orphan answered %" PRIu64 " cycles after the engine reset request, register access accepted after %" PRIu64
              " more\n",
              released - requested, env.lite_read_accept_cycle() - released);
  env.report().check(!(env.last_read() & kStatusHalted), "HALTED after the engine reset (STATUS 0x%x)", env.last_read());
  if (run_until(env, [&] { return env.mem.outstanding() == 0; }, 2000, "orphan response taken")) env.expect_orphans = false;
  env.wait_idle(400000);
  env.run_model();
  env.report().check_eq(env.results.back().status, kStatusOk, "job after the orphan's engine reset");
  finish_checks(env);
}

// Every fault kind at random places: logged with unit and address within
// the bound of its cause, the port quiet within the bound of the log entry,
// the retry and the next job bit-exact. The cause is the bit flip for ECC,
// the last beat of the block for CRC, and the error beat or write response
// at the port for SLVERR.
void test_recovery(Env& env) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;
  env.mem.log_beats(true);
  unsigned unit = gemm_unit(env.build);
  const unsigned placements = static_cast<unsigned>(plusarg_u64(env.context(), "placements", 4));
  // +kinds=MASK picks the fault kinds by bit, in the order of names below
  const unsigned kinds = static_cast<unsigned>(plusarg_u64(env.context(), "kinds", 0xf));
  const char* names[] = {"ECC_DOUBLE", "CRC_MISMATCH", "RD_SLVERR", "WR_SLVERR"};
  uint64_t worst_log[4] = {};
  uint64_t worst_quiet[4] = {};
  uint32_t tag = 0x25000;

  for (unsigned round = 0; round < placements && env.running(); ++round) {
    for (unsigned kind = 0; kind < 4 && env.running(); ++kind) {
      if (!(kinds & (1u << kind))) continue;
      unsigned seq = 16 + env.random().below(49);
      Job job = gemm_job(env, layout, tag++, {make_gemm(env, seq, (2 + env.random().below(3)) * unit, (1 + env.random().below(3)) * unit)});
      const PlacedGemm& placed = job.gemms[0];
      uint64_t x = instr_memory(job.program[0]);
      uint64_t x_bytes = static_cast<uint64_t>(seq) * placed.fields.x_pitch;
      uint32_t faults = env.read(kRegFaultCount);
      size_t windows = env.fault_windows.size();
      size_t errors = env.mem.errors.size();
      uint64_t cause = 0;
      Injection injection;
      injection.unit = kUnitDma;

      if (kind == 0) {
        env.mem.hold_rules.push_back({false, placed.weight_addr, placed.weight_addr + placed.weight_bytes, 2, -1});
        env.ring_doorbell();
        run_until(env, [&] { return env.mem.beat_cycles(x, x + x_bytes).size() >= x_bytes / kBeatBytes; }, 400000, "X loaded");
        env.idle(100);
        unsigned row = env.random().below(seq);
        uint32_t word = placed.fields.x_addr + row * placed.fields.x_pitch + 8 * env.random().below(placed.gemm.k / 8);
        rams.flip_double(word);
        cause = env.now();
        std::printf("double-bit error planted in X at 0x%05x, cycle %" PRIu64 "\n", word, cause);
        std::fflush(stdout);
        env.mem.hold_rules.clear();
        env.mem.release_held();
        injection = {0, index_of(job, kOpGemm), kEvEccDouble, kUnitArray, word};
      } else if (kind == 1) {
        unsigned blocks = placed.gemm.n / env.build.num_pe;
        uint64_t size = block_bytes(env.build, placed.gemm.k);
        uint64_t block = placed.weight_addr + size * env.random().below(blocks);
        uint64_t corrupt = block + 32 + env.random().below(static_cast<uint32_t>(size - 32));
        uint8_t clean = env.mem.memory.read8(corrupt);
        env.mem.memory.write8(corrupt, clean ^ static_cast<uint8_t>(1u << env.random().below(8)));
        env.ring_doorbell();
        run_until(env, [&] { return env.fault_windows.size() > windows; }, 400000, "CRC mismatch posted");
        // the retry fetches a clean block
        env.mem.memory.write8(corrupt, clean);
        std::vector<uint64_t> beats = env.mem.beat_cycles(block, block + size);
        cause = 0;
        for (uint64_t beat : beats) {
          if (beat <= env.fault_windows.back().posted) cause = std::max(cause, beat);
        }
        env.report().check(beats.size() >= size / kBeatBytes, "corrupted block not fully delivered before its fault");
        injection = {0, index_of(job, kOpGemm), kEvCrcMismatch, kUnitDma, block};
      } else if (kind == 2) {
        bool weights = env.random().chance(50);
        uint64_t target = weights ? beat_inside(env, placed.weight_addr, placed.weight_bytes, 1) : beat_inside(env, x, x_bytes, 1);
        int beat = env.random().chance(50) ? -1 : static_cast<int>(env.random().below(8));
        env.mem.error_rules.push_back({false, target, target + kBeatBytes, weights ? 2 : 1, beat, 2, 1});
        env.ring_doorbell();
        injection = {0, index_of(job, weights ? kOpGemm : kOpLoad), kEvRdSlverr, kUnitDma, 0};
      } else {
        uint64_t target = beat_inside(env, placed.y_mem, y_bytes(placed), 1);
        env.mem.error_rules.push_back({true, target, target + kBeatBytes, 3, -1, 2, 1});
        env.ring_doorbell();
        injection = {0, index_of(job, kOpStore), kEvWrSlverr, kUnitDma, 0};
      }
      env.wait_idle(600000);
      env.mem.error_rules.clear();

      if (kind >= 2) {
        if (!env.report().check(env.mem.errors.size() == errors + 1, "%s: %zu error responses given", names[kind],
                                env.mem.errors.size() - errors)) {
          return;
        }
        cause = env.mem.errors[errors].cycle;
        injection.address = env.mem.errors[errors].address;
      }
      if (!env.report().check(env.fault_windows.size() == windows + 1, "%s: fault interrupt seen %zu times", names[kind],
                              env.fault_windows.size() - windows)) {
        return;
      }
      const FaultWindow& window = env.fault_windows.back();
      uint64_t logged = window.posted - cause;
      uint64_t quiet = window.quiet - window.posted;
      worst_log[kind] = std::max(worst_log[kind], logged);
      worst_quiet[kind] = std::max(worst_quiet[kind], quiet);
      std::printf("%s at 0x%" PRIx64 ": logged %" PRIu64 " cycles after its cause, port quiet %" PRIu64 " cycles later\n",
                  names[kind], injection.address, logged, quiet);
      env.report().check(logged <= kRecoveryBound, "%s logged %" PRIu64 " cycles after its cause", names[kind], logged);
      expect_entries(env, faults, {{injection.code, injection.unit, injection.address, false, 1, job.tag}}, names[kind]);

      gemm_job(env, layout, tag++, {make_gemm(env, 16, 2 * unit, unit)});
      env.ring_doorbell();
      env.wait_idle(400000);
      size_t first = env.results.size();
      run_model_with(env, job.slot, injection);
      if (env.results.size() == first + 2) {
        env.report().check_eq(env.results[first].status, kStatusOk, "retried job status");
        env.report().check_eq(env.results[first].retries, 1, "retries of the faulted job");
        env.report().check_eq(env.results[first + 1].status, kStatusOk, "status of the job after it");
      }
      env.compare_memory(names[kind]);
      check_counters(env);
      env.check_quiet();
    }
  }
  std::printf("recovery, worst of %u placements: log delay from the cause, then port quiet from the log entry (bound %" PRIu64 ")\n",
              placements, kRecoveryBound);
  for (unsigned kind = 0; kind < 4; ++kind) {
    if (!(kinds & (1u << kind))) continue;
    std::printf("  %-12s logged within %4" PRIu64 " cycles, quiet within %4" PRIu64 " cycles\n", names[kind], worst_log[kind],
                worst_quiet[kind]);
  }
  check_windows(env, kRecoveryBound);
}

// Double-bit errors planted in every word of a GEMM's last output row just
// before the GEMM, with END or BOUNDARY right after it. A whole-word write
// may replace such a word unread. If the design reads one, the fault must
// come before END or BOUNDARY lets the job on: logged as primary, retried
// from a checkpoint before the GEMM, and the output bit-exact.
void late_fault(Env& env, bool boundary) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(64))) return;
  env.mem.log_beats(true);
  unsigned unit = gemm_unit(env.build);
  unsigned seq = 16 + env.random().below(49);
  GemmCase c = make_gemm(env, seq, 2 * unit, 2 * unit);
  std::vector<Instr> program;
  PlacedGemm placed = place_gemm(env.build, env.both, layout.inputs, layout.weights, layout.outputs, c, kSpadActBase,
                                 program, false);
  placed.y_pitch_mem = placed.fields.y_pitch;
  placed.y_mem = layout.outputs.take(y_bytes(placed));
  Instr store = instr_store(placed.y_mem, placed.fields.y_addr, placed.fields.y_pitch, seq, placed.fields.y_pitch,
                            placed.fields.y_pitch);
  if (boundary) {
    program.push_back(instr_boundary());
    program.push_back(store);
  }
  program.push_back(instr_end());
  Job job = queue_program(env, layout, 0x26000, seq, program);
  job.gemms.push_back(placed);
  Job reader;
  if (!boundary) reader = queue_program(env, layout, 0x26001, seq, {store, instr_end()});

  uint64_t x = instr_memory(program[0]);
  uint64_t x_bytes = static_cast<uint64_t>(seq) * placed.fields.x_pitch;
  env.mem.hold_rules.push_back({false, placed.weight_addr, placed.weight_addr + placed.weight_bytes, 2, -1});
  uint32_t faults = env.read(kRegFaultCount);
  uint32_t busy = env.read(kRegArrayBusy);
  env.ring_doorbell();
  run_until(env, [&] { return env.mem.beat_cycles(x, x + x_bytes).size() >= x_bytes / kBeatBytes; }, 400000, "X loaded");
  env.idle(100);
  // one word of the last row's last N-tile, the GEMM's last write
  std::set<uint32_t> planted;
  uint32_t last_row = placed.fields.y_addr + (seq - 1) * placed.fields.y_pitch;
  unsigned tile_words = std::max(1u, env.build.num_pe / 8);
  uint32_t word = last_row + c.n - 8 * tile_words + 8 * env.random().below(tile_words);
  rams.flip_double(word);
  planted.insert(word);
  std::printf("double-bit error planted at 0x%05x, the last output row starts at 0x%05x\n", word, last_row);
  env.mem.hold_rules.clear();
  env.mem.release_held();
  env.wait_idle(600000);
  uint32_t rows = env.read(kRegArrayBusy) - busy;

  std::vector<FaultEntry> log = entries_since(env, faults);
  std::vector<FaultEntry> found;
  for (const FaultEntry& entry : log) {
    print_entry(entry);
    if (entry.code == kEvEccDouble && planted.count(static_cast<uint32_t>(entry.address))) found.push_back(entry);
    env.report().check(entry.code == kEvEccDouble && planted.count(static_cast<uint32_t>(entry.address)),
                       "fault 0x%02x at 0x%" PRIx64 " is none of the planted errors", entry.code, entry.address);
  }
  uint64_t gemm_rows = static_cast<uint64_t>(seq) * (c.k / env.build.pe_mults) * (c.n / env.build.num_pe);
  JobScript script;
  if (found.empty()) {
    std::printf("no planted error was read: the GEMM wrote its last row in whole words\n");
    env.report().check_eq(rows, gemm_rows, "ARRAY_BUSY of one GEMM");
  } else {
    const FaultEntry& first = found.front();
    env.report().check(!first.secondary && first.attempt == 1 && first.job == job.tag,
                       "a double-bit error found by the GEMM's write passed %s: secondary %d attempt %u job 0x%x",
                       boundary ? "BOUNDARY" : "END", first.secondary, first.attempt, first.job);
    env.report().check(first.unit == kUnitSpad || first.unit == kUnitRequant,
                       "double-bit error of a write logged by unit %u, not the scratchpad or the requantizer", first.unit);
    env.report().check(rows > gemm_rows && rows <= 2 * gemm_rows,
                       "ARRAY_BUSY rose by %u, the GEMM has %" PRIu64 " rows and must run again after the fault", rows, gemm_rows);
    script.injections.push_back({0, index_of(job, kOpGemm), kEvEccDouble, first.unit, first.address});
    std::printf("%zu planted errors read, the first at 0x%" PRIx64 " by unit %u\n", found.size(), first.address, first.unit);
  }
  env.run_model([&](unsigned slot) { return slot == job.slot ? script : JobScript(); });
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "job status");
  finish_checks(env);
}

void test_late_end(Env& env) { late_fault(env, false); }

void test_late_boundary(Env& env) { late_fault(env, true); }

// An abort while the descriptor or the mask is being fetched, by software or
// by the watchdog, a job-fatal event of the error manager: the aborted
// attempt never starts its steps.
void fetch_abort(Env& env, bool watchdog) {
  bring_up(env);
  Layout layout;
  env.mem.log_beats(true);
  unsigned unit = gemm_unit(env.build);
  std::map<unsigned, JobScript> scripts;
  uint32_t tag = 0x27000;

  auto run_phase = [&](bool mask) {
    Job job = gemm_job(env, layout, tag++, {make_gemm(env, 16, 2 * unit, 2 * unit)});
    uint64_t slot = env.slot_address(job.slot);
    uint64_t low = mask ? job.mask : slot;
    uint64_t high = mask ? job.mask + 64 : slot + 32;
    env.mem.hold_rules.push_back({false, low, high, 0, 1});
    size_t held = env.mem.held_addresses.size();
    size_t windows = env.fault_windows.size();
    uint32_t faults = env.read(kRegFaultCount);
    uint32_t records = env.read(kRegJobsDone);
    const char* what = mask ? (watchdog ? "watchdog during the mask fetch" : "software abort during the mask fetch")
                            : (watchdog ? "watchdog during the descriptor fetch" : "software abort during the descriptor fetch");
    if (watchdog) env.write(kRegWatchdog, 300);
    env.ring_doorbell();
    if (!run_until(env, [&] { return env.mem.held_addresses.size() > held; }, 100000, "fetch held")) return;
    if (watchdog) {
      if (!run_until(env, [&] { return env.fault_windows.size() > windows; }, 5000, "watchdog fault posted")) return;
      env.write(kRegWatchdog, 0);
    } else {
      env.idle(env.random().below(50));
      env.report().check(env.read(kRegStatus) & kStatusBusy, "%s: BUSY clear during the fetch", what);
      env.write(kRegCtrl, kCtrlEnable | kCtrlAbort);
    }
    env.idle(50 + env.random().below(200));
    env.report().check(env.read(kRegStatus) & kStatusBusy, "%s: the job retired with its fetch outstanding", what);
    uint64_t released = env.now();
    env.mem.release_held();
    env.mem.hold_rules.clear();
    env.wait_idle(100000);
    env.report().check_eq(env.read(kRegJobsDone) - records, 1, "jobs retired");

    // A program fetch may run beside the mask fetch, so behind a held mask
    // only the steps' own reads show that the job started.
    std::vector<uint64_t> started;
    if (mask) {
      const PlacedGemm& placed = job.gemms[0];
      uint64_t x = instr_memory(job.program[0]);
      started = env.mem.beat_cycles(x, x + static_cast<uint64_t>(job.seq) * placed.fields.x_pitch);
      std::vector<uint64_t> weights = env.mem.beat_cycles(placed.weight_addr, placed.weight_addr + placed.weight_bytes);
      started.insert(started.end(), weights.begin(), weights.end());
    } else {
      started = env.mem.beat_cycles(job.prog, job.prog_end());
      std::vector<uint64_t> mask_beats = env.mem.beat_cycles(job.mask, job.mask + 64);
      started.insert(started.end(), mask_beats.begin(), mask_beats.end());
    }
    std::vector<uint64_t> fetched = env.mem.beat_cycles(low, high);
    std::printf("%s: %zu mask beats and %zu program beats read\n", what, env.mem.beat_cycles(job.mask, job.mask + 64).size(),
                env.mem.beat_cycles(job.prog, job.prog_end()).size());
    if (watchdog) {
      uint64_t restart = windows < env.fault_windows.size() ? env.fault_windows[windows].quiet : 0;
      env.report().check(restart > released, "%s: the drain ended before the held fetch was answered", what);
      for (uint64_t beat : started) {
        env.report().check(beat > restart, "%s: read at %" PRIu64 " for the job before its retry at %" PRIu64, what, beat, restart);
      }
      size_t again = 0;
      for (uint64_t beat : fetched) again += beat > restart;
      std::printf("%s: the retry read the held range again in %zu beats\n", what, again);
      expect_entries(env, faults, {{kEvWatchdog, kUnitErrmgr, 0, false, 1, mask ? job.tag : 0}}, what);
      scripts[job.slot].injections.push_back({0, mask ? kMaskFetch : kDescriptorFetch, kEvWatchdog, kUnitErrmgr, 0});
    } else {
      env.report().check(started.empty(), "%s: %zu beats read for the steps of the aborted job", what, started.size());
      env.report().check_eq(env.read(kRegFaultCount), faults, "FAULT_COUNT after a software abort");
      uint32_t record = env.mem.memory.read32(slot + kRecordOffset);
      env.report().check_eq(record, 0x80000000u | kStatusAborted, "record of the job aborted during its fetch");
      scripts[job.slot].abort_attempt = 0;
    }
    env.report().check_eq(env.mem.outstanding(), 0, "AXI transactions outstanding after the phase");
    env.run_model([&](unsigned s) { return scripts.count(s) ? scripts[s] : JobScript(); });
    env.report().check_eq(env.results.back().status, watchdog ? kStatusOk : kStatusAborted, what);
    env.check_registers();
  };

  run_phase(false);
  if (env.read(kRegJobsDone) == env.model.jobs_done()) run_phase(true);

  gemm_job(env, layout, tag++, {make_gemm(env, 24, 2 * unit, 2 * unit)});
  env.ring_doorbell();
  env.wait_idle(100000);
  env.run_model();
  env.report().check_eq(env.results.back().status, kStatusOk, "job after the aborted fetches");
  finish_checks(env);
}

void test_fetch_abort(Env& env) { fetch_abort(env, false); }

void test_fetch_watchdog(Env& env) { fetch_abort(env, true); }

// Two read bursts return SLVERR on their last beats in consecutive cycles,
// the last transactions of a drain, so their events are still in the DMA
// when the port goes quiet.
void test_drain_events(Env& env) {
  bring_up(env);
  Layout layout;
  std::map<unsigned, JobScript> scripts;
  uint32_t tag = 0x28000;
  for (unsigned round = 0; round < 3 && env.running(); ++round) {
    // rows of one beat, each its own burst, and the two late rows last, so
    // that the LOAD fits the 32 reads the DMA keeps outstanding
    unsigned row_first = 2 + env.random().below(8);
    unsigned row_late = row_first + 4 + env.random().below(12);
    const unsigned rows = row_late + 2;
    std::vector<uint8_t> data(rows * 64);
    for (auto& byte : data) byte = static_cast<uint8_t>(env.random().next());
    uint64_t source = layout.inputs.take(data.size());
    env.poke(source, data.data(), data.size());
    uint64_t target = layout.outputs.take(rows * 32);
    uint32_t spad = kSpadActBase + 0x1000 * round;
    Job job = queue_program(env, layout, tag++, 16,
                            {instr_load(source, spad, 32, rows, 64, 32), instr_store(target, spad, 32, rows, 32, 32),
                             instr_end()});
    uint64_t first = source + 64 * row_first;
    uint64_t late = source + 64 * row_late;
    env.mem.error_rules.push_back({false, first, first + 32, 1, -1, 2, 1});
    env.mem.error_rules.push_back({false, late, late + 64 + 32, 1, -1, 2, 2});
    env.mem.hold_rules.push_back({false, first, first + 32, 1, 1});
    env.mem.hold_rules.push_back({false, late, late + 64 + 32, 1, 2});
    size_t held = env.mem.held_addresses.size();
    size_t windows = env.fault_windows.size();
    size_t errors = env.mem.errors.size();
    uint32_t faults = env.read(kRegFaultCount);
    env.ring_doorbell();
    if (!run_until(env, [&] { return env.mem.held_addresses.size() >= held + 3; }, 100000, "three rows held")) return;
    env.mem.release_held(false, first, first + 1);
    if (!run_until(env, [&] { return env.fault_windows.size() > windows; }, 20000, "first error posted")) return;
    if (!run_until(env, [&] { return env.mem.outstanding() == 2; }, 20000, "the drain down to the two held rows")) return;
    env.idle(env.random().below(30));
    MemSettings normal = env.mem.settings;
    env.mem.settings.r_gap = 0;
    env.mem.release_held();
    env.mem.hold_rules.clear();
    run_until(env, [&] { return env.mem.outstanding() == 0; }, 2000, "held rows answered");
    env.mem.settings = normal;
    env.wait_idle(200000);

    if (!env.report().check(env.mem.errors.size() == errors + 3, "%zu error responses given, expected 3",
                            env.mem.errors.size() - errors)) {
      return;
    }
    uint64_t gap = env.mem.errors[errors + 2].cycle - env.mem.errors[errors + 1].cycle;
    std::printf("round %u: last two SLVERR beats %" PRIu64 " cycle(s) apart, %" PRIu64 " cycles after the first error\n", round,
                gap, env.mem.errors[errors + 1].cycle - env.mem.errors[errors].cycle);
    env.report().check_eq(gap, 1, "cycles between the two SLVERR beats of the drain");
    expect_entries(env, faults,
                   {{kEvRdSlverr, kUnitDma, env.mem.errors[errors].address, false, 1, job.tag},
                    {kEvRdSlverr, kUnitDma, env.mem.errors[errors + 1].address, true, 1, job.tag},
                    {kEvRdSlverr, kUnitDma, env.mem.errors[errors + 2].address, true, 1, job.tag}},
                   "SLVERR events at the end of a drain");
    scripts[job.slot].injections.push_back({0, 0, kEvRdSlverr, kUnitDma, env.mem.errors[errors].address});
  }
  unsigned unit = gemm_unit(env.build);
  gemm_job(env, layout, tag++, {make_gemm(env, 24, 2 * unit, 2 * unit)});
  env.ring_doorbell();
  env.wait_idle(400000);
  env.run_model([&](unsigned slot) { return scripts.count(slot) ? scripts[slot] : JobScript(); });
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "job status");
  for (size_t i = 0; i + 1 < env.results.size(); ++i) env.report().check_eq(env.results[i].retries, 1, "retries");
  finish_checks(env);
  check_windows(env, kRecoveryBound);
}

// The same with the drain started by a double-bit error in a GEMM's X,
// while the last two one-beat rows of an independent LOAD are held.
void test_drain_events_ecc(Env& env) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;
  env.mem.log_beats(true);
  // the held rows wait for the whole GEMM start, longer than the default time-out
  env.write(kRegAxiTimeout, 20000);
  unsigned unit = gemm_unit(env.build);
  std::map<unsigned, JobScript> scripts;
  uint32_t tag = 0x28100;
  for (unsigned round = 0; round < 3 && env.running(); ++round) {
    unsigned seq = 16 + env.random().below(32);
    GemmCase c = make_gemm(env, seq, 2 * unit, unit);
    std::vector<Instr> program;
    PlacedGemm placed = place_gemm(env.build, env.both, layout.inputs, layout.weights, layout.outputs, c, kSpadActBase, program);
    unsigned rows = 8 + env.random().below(16);
    std::vector<uint8_t> data(rows * 64);
    for (auto& byte : data) byte = static_cast<uint8_t>(env.random().next());
    uint64_t source = layout.inputs.take(data.size());
    env.poke(source, data.data(), data.size());
    uint32_t spad = 0x80000 + 0x1000 * round;
    uint64_t target = layout.outputs.take(rows * 32);
    program.insert(program.begin() + 1, instr_load(source, spad, 32, rows, 64, 32));
    program.push_back(instr_store(target, spad, 32, rows, 32, 32));
    program.push_back(instr_end());
    Job job = queue_program(env, layout, tag++, seq, program);

    uint64_t late = source + 64 * (rows - 2);
    uint64_t x = instr_memory(program[0]);
    uint64_t x_bytes = static_cast<uint64_t>(seq) * placed.fields.x_pitch;
    env.mem.error_rules.push_back({false, late, late + 96, 1, -1, 2, 2});
    env.mem.hold_rules.push_back({false, late, late + 96, 1, 2});
    env.mem.hold_rules.push_back({false, placed.weight_addr, placed.weight_addr + placed.weight_bytes, 2, -1});
    size_t held = env.mem.held_addresses.size();
    size_t windows = env.fault_windows.size();
    size_t errors = env.mem.errors.size();
    uint32_t faults = env.read(kRegFaultCount);
    env.ring_doorbell();
    if (!run_until(env, [&] {
          return env.mem.beat_cycles(x, x + x_bytes).size() >= x_bytes / kBeatBytes &&
                 env.mem.held_addresses.size() >= held + 2;
        }, 100000, "X loaded and two rows held")) {
      return;
    }
    env.idle(100);
    uint32_t word = placed.fields.x_addr + env.random().below(seq) * placed.fields.x_pitch + 8 * env.random().below(c.k / 8);
    rams.flip_double(word);
    env.mem.hold_rules.clear();
    env.mem.release_held(false, placed.weight_addr, placed.weight_addr + placed.weight_bytes);
    if (!run_until(env, [&] { return env.fault_windows.size() > windows; }, 20000, "double-bit error posted")) return;
    if (!run_until(env, [&] { return env.mem.outstanding() == 2; }, 20000, "the drain down to the two held rows")) return;
    env.idle(env.random().below(30));
    MemSettings normal = env.mem.settings;
    env.mem.settings.r_gap = 0;
    env.mem.release_held();
    run_until(env, [&] { return env.mem.outstanding() == 0; }, 2000, "held rows answered");
    env.mem.settings = normal;
    env.wait_idle(200000);

    if (!env.report().check(env.mem.errors.size() == errors + 2, "%zu error responses given, expected 2",
                            env.mem.errors.size() - errors)) {
      return;
    }
    uint64_t gap = env.mem.errors[errors + 1].cycle - env.mem.errors[errors].cycle;
    std::printf("round %u: double-bit error at 0x%05x, the two SLVERR beats %" PRIu64 " cycle(s) apart\n", round, word, gap);
    env.report().check_eq(gap, 1, "cycles between the two SLVERR beats of the drain");
    expect_entries(env, faults,
                   {{kEvEccDouble, kUnitArray, word, false, 1, job.tag},
                    {kEvRdSlverr, kUnitDma, env.mem.errors[errors].address, true, 1, job.tag},
                    {kEvRdSlverr, kUnitDma, env.mem.errors[errors + 1].address, true, 1, job.tag}},
                   "SLVERR events at the end of a drain started by a double-bit error");
    scripts[job.slot].injections.push_back({0, index_of(job, kOpGemm), kEvEccDouble, kUnitArray, word});
  }
  gemm_job(env, layout, tag++, {make_gemm(env, 24, 2 * unit, 2 * unit)});
  env.ring_doorbell();
  env.wait_idle(400000);
  env.run_model([&](unsigned slot) { return scripts.count(slot) ? scripts[slot] : JobScript(); });
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "job status");
  for (size_t i = 1; i + 1 < env.results.size(); ++i) env.report().check_eq(env.results[i].retries, 1, "retries");
  finish_checks(env);
  check_windows(env, kRecoveryBound);
}

// SLVERR on a descriptor and on a mask: the retry reads the same slot again
// and never reruns the previous job's program.
void test_fetch_retry(Env& env) {
  bring_up(env);
  Layout layout;
  env.mem.log_beats(true);
  unsigned unit = gemm_unit(env.build);
  Job first = gemm_job(env, layout, 0x29000, {make_gemm(env, 16, 2 * unit, 2 * unit)});
  Job desc_error = gemm_job(env, layout, 0x29001, {make_gemm(env, 24, 2 * unit, unit)});
  Job mask_error = gemm_job(env, layout, 0x29002, {make_gemm(env, 16, unit, 2 * unit)});
  Job last = gemm_job(env, layout, 0x29003, {make_gemm(env, 16, 2 * unit, unit)});
  uint64_t slot = env.slot_address(desc_error.slot);
  env.mem.error_rules.push_back({false, slot, slot + 32, 0, static_cast<int>(env.random().below(2)) - 1, 2, 1});
  env.mem.error_rules.push_back({false, mask_error.mask, mask_error.mask + 64, 0, -1, 2, 1});
  uint32_t faults = env.read(kRegFaultCount);
  env.ring_doorbell();
  env.wait_idle(800000);

  if (!env.report().check(env.mem.errors.size() == 2, "%zu error responses given, expected 2", env.mem.errors.size())) return;
  expect_entries(env, faults,
                 {{kEvRdSlverr, kUnitDma, env.mem.errors[0].address, false, 1, 0},
                  {kEvRdSlverr, kUnitDma, env.mem.errors[1].address, false, 1, mask_error.tag}},
                 "SLVERR on a descriptor, then on a mask");
  if (env.report().check(!env.record_responses.empty(), "no record written")) {
    uint64_t retired = env.record_responses.front();
    for (uint64_t beat : env.mem.beat_cycles(first.prog, first.prog_end())) {
      env.report().check(beat < retired, "first job's program read at %" PRIu64 ", after it retired at %" PRIu64, beat, retired);
    }
    const PlacedGemm& output = first.gemms[0];
    for (const WriteAddress& write : env.writes) {
      bool into = write.address >= output.y_mem && write.address < output.y_mem + y_bytes(output);
      env.report().check(!(into && write.cycle > retired), "first job's output written again at %" PRIu64, write.cycle);
    }
  }
  env.report().check(env.mem.beat_cycles(slot, slot + 32).size() >= 2, "the failed descriptor was not read again");
  env.run_model([&](unsigned s) {
    JobScript script;
    if (s == desc_error.slot) script.injections.push_back({0, kDescriptorFetch, kEvRdSlverr, kUnitDma, env.mem.errors[0].address});
    if (s == mask_error.slot) script.injections.push_back({0, kMaskFetch, kEvRdSlverr, kUnitDma, env.mem.errors[1].address});
    return script;
  });
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "job status");
  env.report().check_eq(env.results.at(1).retries, 1, "retries after the descriptor error");
  env.report().check_eq(env.results.at(2).retries, 1, "retries after the mask error");
  finish_checks(env);
  check_windows(env, kRecoveryBound);
  (void)last;
}

// Descriptor and mask reads that fail on every attempt: the job retires
// FAILED with its record in its own slot, the head advances and its program
// is never read.
void test_fetch_fail(Env& env) {
  bring_up(env);
  Layout layout;
  env.mem.log_beats(true);
  unsigned unit = gemm_unit(env.build);
  gemm_job(env, layout, 0x2e000, {make_gemm(env, 16, 2 * unit, 2 * unit)});
  Job desc_error = gemm_job(env, layout, 0x2e001, {make_gemm(env, 24, 2 * unit, unit)});
  Job mask_error = gemm_job(env, layout, 0x2e002, {make_gemm(env, 16, unit, 2 * unit)});
  gemm_job(env, layout, 0x2e003, {make_gemm(env, 16, 2 * unit, unit)});
  uint64_t slot = env.slot_address(desc_error.slot);
  env.mem.error_rules.push_back({false, slot, slot + 32, 0, -1, 2, -1});
  env.mem.error_rules.push_back({false, mask_error.mask, mask_error.mask + 64, 0, -1, 2, -1});
  uint32_t faults = env.read(kRegFaultCount);
  env.ring_doorbell();
  env.wait_idle(800000);
  env.mem.error_rules.clear();

  if (!env.report().check(env.mem.errors.size() == 6, "%zu error responses given, expected 3 a job", env.mem.errors.size())) return;
  std::vector<Expected> wanted;
  for (unsigned attempt = 1; attempt <= 3; ++attempt) wanted.push_back({kEvRdSlverr, kUnitDma, env.mem.errors[0].address, false, static_cast<uint8_t>(attempt), 0});
  for (unsigned attempt = 1; attempt <= 3; ++attempt) {
    wanted.push_back({kEvRdSlverr, kUnitDma, env.mem.errors[3].address, false, static_cast<uint8_t>(attempt), mask_error.tag});
  }
  expect_entries(env, faults, wanted, "persistent SLVERR on a descriptor, then on a mask");
  for (const Job* job : {&desc_error, &mask_error}) {
    env.report().check(env.mem.beat_cycles(job->prog, job->prog_end()).empty(), "program of job 0x%x read", job->tag);
  }
  // a descriptor that never arrived without an error gives the tag zero
  uint64_t record = slot + kRecordOffset;
  env.report().check_eq(env.mem.memory.read32(record + 4), 0, "record tag of the job whose descriptor never arrived");

  env.run_model([&](unsigned s) {
    JobScript script;
    for (unsigned attempt = 0; attempt < 3; ++attempt) {
      if (s == desc_error.slot) {
        script.injections.push_back({attempt, kDescriptorFetch, kEvRdSlverr, kUnitDma, env.mem.errors[0].address});
      }
      if (s == mask_error.slot) script.injections.push_back({attempt, kMaskFetch, kEvRdSlverr, kUnitDma, env.mem.errors[3].address});
    }
    return script;
  });
  const uint8_t expected[] = {kStatusOk, kStatusFailed, kStatusFailed, kStatusOk};
  for (size_t i = 0; i < env.results.size() && i < 4; ++i) env.report().check_eq(env.results[i].status, expected[i], "job status");
  env.report().check_eq(env.results.at(1).tag, 0, "model tag of the job whose descriptor never arrived");
  finish_checks(env);
  check_windows(env, kRecoveryBound);
}

// Single-bit errors planted in the scratchpad and the parameter store while
// jobs run never change an output, and ECC_CORR counts at least those in
// words that are read before they are written again.
void test_ecc_single_random(Env& env) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;
  env.mem.log_beats(true);
  unsigned unit = gemm_unit(env.build);
  std::vector<uint8_t> table = gelu_table();
  uint64_t gelu = layout.inputs.take(256);
  env.poke(gelu, table.data(), table.size());
  std::set<uint32_t> flipped;
  uint32_t sure = 0;
  uint32_t corrected = env.read(kRegEccCorr);
  uint32_t faults = env.read(kRegFaultCount);

  auto random_word = [&]() -> uint32_t {
    if (env.random().chance(15)) return kSpadParamBase + 8 * env.random().below(kParamBytes / 8);
    uint32_t group = env.random().below(8);
    return (group << 17) | (env.random().below(env.build.spad_depth) << 6) | (env.random().below(8) << 3);
  };
  auto flip_new = [&](uint32_t word) {
    if (flipped.count(word)) return false;
    flipped.insert(word);
    rams.flip_single(word);
    return true;
  };

  const unsigned jobs = static_cast<unsigned>(plusarg_u64(env.context(), "jobs", 12));
  for (unsigned n = 0; n < jobs && env.running(); ++n) {
    unsigned seq = 16 + env.random().below(49);
    // The weights are held back until X is in, so they stay well below the
    // 32 reads the DMA keeps outstanding, and a BOUNDARY keeps their fetch
    // behind the LOAD.
    GemmCase c = random_gemm(env.random(), seq, (2 + env.random().below(3)) * unit, (1 + env.random().below(3)) * unit,
                             n % 2 == 1, n % 6 == 2);
    c.blocks_per_stage = 1 + env.random().below(2);
    std::vector<Instr> program = {instr_load_param(gelu, kParamGelu, 256)};
    uint32_t base = kSpadActBase + 0x20000 * env.random().below(3);
    PlacedGemm placed = place_gemm(env.build, env.both, layout.inputs, layout.weights, layout.outputs, c, base, program);
    program.insert(program.end() - 2, instr_boundary());
    program.push_back(instr_end());
    Job job = queue_program(env, layout, 0x2a000 + n, seq, program);
    job.gemms.push_back(placed);

    // flips in X between its LOAD and the GEMM are sure to be read
    uint64_t x = instr_memory(program[1]);
    uint64_t x_bytes = static_cast<uint64_t>(seq) * placed.fields.x_pitch;
    env.mem.hold_rules.push_back({false, placed.weight_addr, placed.weight_addr + placed.weight_bytes, 2, -1});
    env.ring_doorbell();
    run_until(env, [&] { return env.mem.beat_cycles(x, x + x_bytes).size() >= x_bytes / kBeatBytes; }, 400000, "X loaded");
    env.idle(100);
    for (unsigned i = 0; i < 4; ++i) {
      uint32_t word = placed.fields.x_addr + env.random().below(seq) * placed.fields.x_pitch + 8 * env.random().below(c.k / 8);
      if (flip_new(word)) ++sure;
    }
    env.mem.hold_rules.clear();
    env.mem.release_held();

    // and anywhere at random while the job runs
    uint64_t start = env.now();
    while (env.running() && env.now() - start < 400000) {
      env.idle(20 + env.random().below(200));
      flip_new(random_word());
      if (!(env.read(kRegStatus) & kStatusBusy) && env.read(kRegRingHead) == env.tail()) break;
    }
    env.wait_idle(400000);
    std::printf("job %u: L %u K %u N %u, %zu single-bit errors planted so far, cycle %" PRIu64 "\n", n, seq, c.k, c.n,
                flipped.size(), env.now());
    std::fflush(stdout);
  }
  // the scrubber has time to pass the parameter store
  env.idle(20000);

  env.run_model();
  for (const auto& result : env.results) {
    env.report().check_eq(result.status, kStatusOk, "job status");
    env.report().check_eq(result.retries, 0, "retries");
  }
  uint32_t counted = env.read(kRegEccCorr) - corrected;
  uint32_t last = env.read(kRegEccAddr);
  std::printf("%zu single-bit errors planted, %u of them in X before its GEMM; ECC_CORR rose by %u, ECC_ADDR 0x%05x\n",
              flipped.size(), sure, counted, last);
  env.report().check(counted >= sure, "ECC_CORR rose by %u, below the %u errors sure to be read", counted, sure);
  env.report().check(flipped.count(last & ~7u), "ECC_ADDR 0x%x is not a planted error", last);
  env.report().check_eq(env.read(kRegFaultCount), faults, "FAULT_COUNT after single-bit errors only");
  finish_checks(env);
}

// reads the entries logged since acked and acknowledges them
void take_log(Env& env, uint32_t& acked, std::vector<FaultEntry>& seen) {
  uint32_t count = env.read(kRegFaultCount);
  if (count == acked) return;
  uint32_t first = count - acked > 16 ? count - 16 : acked;
  for (uint32_t n = first; n != count; ++n) seen.push_back(env.read_fault(n));
  env.write(kRegFaultAck, count);
  acked = count;
}

// Double-bit errors in two words, then in every word, of one K chunk of an X
// row, which the array reads in one request, while the scrubber meets
// double-bit errors planted in the free part of the parameter store. Each X
// word is logged exactly once and in address order, since only the
// accumulator may count a fault in FAULT_DROPPED, each parameter word is
// logged by the scrubber, and software that acknowledges the log as it reads
// it loses nothing.
void test_fault_accounting(Env& env) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;
  env.mem.log_beats(true);
  unsigned unit = gemm_unit(env.build);
  std::vector<uint8_t> zeros(kParamBytes - kParamFree, 0);
  uint64_t blank = layout.inputs.take(zeros.size());
  env.poke(blank, zeros.data(), zeros.size());
  uint32_t acked = env.read(kRegFaultCount);
  env.write(kRegFaultAck, acked);
  uint32_t lost = env.read(kRegFaultLost);
  uint32_t dropped = env.read(kRegFaultDropped);
  std::vector<FaultEntry> seen;

  for (unsigned round = 0; round < 3 && env.running(); ++round) {
    unsigned seq = 16 + env.random().below(32);
    Job job = gemm_job(env, layout, 0x2c000 + round, {make_gemm(env, seq, 2 * unit, unit)});
    const PlacedGemm& placed = job.gemms[0];
    uint64_t x = instr_memory(job.program[0]);
    uint64_t x_bytes = static_cast<uint64_t>(seq) * placed.fields.x_pitch;
    env.mem.hold_rules.push_back({false, placed.weight_addr, placed.weight_addr + placed.weight_bytes, 2, -1});
    size_t first_seen = seen.size();
    uint32_t dropped_before = env.read(kRegFaultDropped);
    size_t grant_mark = top_trace().grants.size();
    env.ring_doorbell();
    run_until(env, [&] { return env.mem.beat_cycles(x, x + x_bytes).size() >= x_bytes / kBeatBytes; }, 400000, "X loaded");
    env.idle(100);

    std::set<uint32_t> x_words;
    uint32_t row = placed.fields.x_addr + env.random().below(seq) * placed.fields.x_pitch;
    for (unsigned byte = 0; byte < env.build.pe_mults; byte += 8) x_words.insert(row + byte);
    while (round == 0 && x_words.size() > 2) x_words.erase(std::next(x_words.begin(), env.random().below(static_cast<uint32_t>(x_words.size()))));
    std::set<uint32_t> param_words;
    while (param_words.size() < 4) param_words.insert(kParamFree + 8 * env.random().below((kParamBytes - kParamFree) / 8));
    Planted planted;
    for (uint32_t word : x_words) {
      rams.flip_double(word);
      planted[word] = env.now();
    }
    for (uint32_t offset : param_words) rams.flip_double(kSpadParamBase + offset);
    env.mem.hold_rules.clear();
    env.mem.release_held();

    auto scrubbed = [&](uint32_t offset) {
      for (size_t i = first_seen; i < seen.size(); ++i) {
        if (seen[i].code == kEvScrubDouble && (seen[i].address == offset || seen[i].address == kSpadParamBase + offset)) return true;
      }
      return false;
    };
    uint64_t start = env.now();
    while (env.running() && env.now() - start < 300000) {
      env.idle(64);
      take_log(env, acked, seen);
      bool all = true;
      for (uint32_t offset : param_words) all = all && scrubbed(offset);
      if (all && !(env.read(kRegStatus) & kStatusBusy) && env.read(kRegRingHead) == env.tail()) break;
    }
    take_log(env, acked, seen);

    // the parameter words are replaced before the next round
    Job rewrite = queue_program(env, layout, 0x2c100 + round, 8,
                                {instr_load_param(blank, kParamFree, static_cast<unsigned>(zeros.size())), instr_end()});
    env.ring_doorbell();
    env.wait_idle(200000);
    env.idle(200);
    take_log(env, acked, seen);

    std::map<uint32_t, unsigned> x_logged;
    std::vector<uint32_t> x_order;
    const FaultEntry* first = nullptr;
    for (size_t i = first_seen; i < seen.size(); ++i) {
      const FaultEntry& entry = seen[i];
      bool x_word = entry.code == kEvEccDouble && x_words.count(static_cast<uint32_t>(entry.address));
      bool param_word = entry.code == kEvScrubDouble &&
                        (param_words.count(static_cast<uint32_t>(entry.address)) ||
                         (entry.address >= kSpadParamBase && param_words.count(static_cast<uint32_t>(entry.address - kSpadParamBase))));
      if (!env.report().check(x_word || param_word, "round %u: entry none of the planted errors", round)) print_entry(entry);
      if (x_word) {
        ++x_logged[static_cast<uint32_t>(entry.address)];
        x_order.push_back(static_cast<uint32_t>(entry.address));
        env.report().check(entry.unit == kUnitArray && entry.attempt == 1 && entry.job == job.tag,
                           "round %u: X error at 0x%" PRIx64 " logged by unit %u, attempt %u, job 0x%x", round, entry.address,
                           entry.unit, entry.attempt, entry.job);
      }
      if (param_word) {
        env.report().check(entry.unit == kUnitScrubber && entry.fault_class == 1, "round %u: scrubber entry unit %u class %u", round,
                           entry.unit, entry.fault_class);
      }
      if (x_word && !entry.secondary && !first) first = &entry;
    }
    for (const auto& word : x_logged) {
      env.report().check(word.second == 1, "round %u: X word 0x%x logged %u times", round, word.first, word.second);
    }
    // each accepted read of a planted word returned poisoned and was logged
    if (grant_trace_on(env)) {
      std::vector<FaultEntry> round_entries(seen.begin() + static_cast<std::ptrdiff_t>(first_seen), seen.end());
      std::string what = "round " + std::to_string(round);
      check_accounting(env, trace_reads(grant_mark, planted), planted, round_entries, what.c_str());
    }
    uint32_t x_dropped = env.read(kRegFaultDropped) - dropped_before;
    std::printf("round %u: %zu X words planted, %zu logged, %u counted in FAULT_DROPPED; %zu parameter words planted\n", round,
                x_words.size(), x_logged.size(), x_dropped, param_words.size());
    env.report().check_eq(x_logged.size(), x_words.size(), "X words logged");
    env.report().check(std::is_sorted(x_order.begin(), x_order.end()), "round %u: the X words of one request are not logged in address order",
                       round);
    env.report().check_eq(x_dropped, 0, "double-bit errors counted in FAULT_DROPPED, which only the accumulator may do");
    for (uint32_t offset : param_words) env.report().check(scrubbed(offset), "round %u: parameter word 0x%x never logged", round, offset);
    if (!env.report().check(first != nullptr, "round %u: no primary X error logged", round)) return;

    // The first fault of the record may be a scrubber entry that came first,
    // so the record's fault fields are checked against the log here.
    const FaultEntry* job_first = nullptr;
    for (size_t i = first_seen; i < seen.size() && !job_first; ++i) {
      if (seen[i].job == job.tag && !seen[i].secondary) job_first = &seen[i];
    }
    if (!job_first) return;
    uint64_t record = env.slot_address(job.slot) + kRecordOffset;
    uint32_t info = env.mem.memory.read32(record);
    // a dropped fault leaves the rewrite incomplete, so the job fails without a retry
    bool retried = x_dropped == 0;
    uint32_t want = 0x80000000u | (retried ? kStatusOk | (1u << 8) : kStatusFailed) | (static_cast<uint32_t>(job_first->code) << 16) |
                    (static_cast<uint32_t>(job_first->unit) << 24) | (static_cast<uint32_t>(job_first->fault_class) << 28);
    env.report().check_eq(info, want, "record word 0 of the job with the planted errors");
    env.report().check_eq(env.mem.memory.read32(record + 0x10), static_cast<uint32_t>(job_first->address), "record fault address");
    env.model.dont_care.fill(record, 1, 4);
    env.model.dont_care.fill(record + 0x10, 1, 8);
    uint32_t address = static_cast<uint32_t>(first->address);
    if (!retried) env.model.set_retry_limit(0);
    size_t results = env.results.size();
    run_model_with(env, job.slot, {0, index_of(job, kOpGemm), kEvEccDouble, kUnitArray, address});
    env.model.set_retry_limit(2);
    if (env.results.size() == results + 2) {
      env.report().check_eq(env.results[results].status, retried ? kStatusOk : kStatusFailed, "job with the planted errors");
      env.report().check_eq(env.results[results + 1].status, kStatusOk, "parameter store job");
    }

    // The scrubber runs in idle cycles that the model does not know, so it
    // may meet a planted word before the rewrite job's LOAD_PARAM replaces
    // it. That class 1 fault is then the job's first fault. Either outcome
    // is accepted, and a first fault must match its own log entry.
    const FaultEntry* rewrite_first = nullptr;
    for (size_t i = first_seen; i < seen.size() && !rewrite_first; ++i) {
      if (seen[i].job == rewrite.tag && !seen[i].secondary) rewrite_first = &seen[i];
    }
    uint64_t rewrite_record = env.slot_address(rewrite.slot) + kRecordOffset;
    uint32_t rewrite_info = env.mem.memory.read32(rewrite_record);
    uint64_t rewrite_address = env.mem.memory.read32(rewrite_record + 0x10) |
                               (static_cast<uint64_t>(env.mem.memory.read32(rewrite_record + 0x14)) << 32);
    bool rewrite_fault = (rewrite_info & 0x7fff0000u) != 0 || rewrite_address != 0;
    if (rewrite_fault) {
      std::printf("round %u: parameter store job retired with the scrubber's fault at 0x%" PRIx64 " as its first fault\n", round,
                  rewrite_address);
      bool planted_word = rewrite_address >= kSpadParamBase && param_words.count(static_cast<uint32_t>(rewrite_address - kSpadParamBase));
      planted_word = planted_word || param_words.count(static_cast<uint32_t>(rewrite_address));
      env.report().check(planted_word, "round %u: parameter store job's first fault at 0x%" PRIx64 ", not a planted parameter word",
                         round, rewrite_address);
      uint32_t want_info = env.model.memory.read32(rewrite_record) | (static_cast<uint32_t>(kEvScrubDouble) << 16) |
                           (static_cast<uint32_t>(kUnitScrubber) << 24) | (static_cast<uint32_t>(class_of(kEvScrubDouble)) << 28);
      env.report().check_eq(rewrite_info, want_info, "record word 0 of the parameter store job");
      bool logged = rewrite_first && rewrite_first->code == kEvScrubDouble && rewrite_first->unit == kUnitScrubber &&
                    rewrite_first->fault_class == class_of(kEvScrubDouble) && rewrite_first->address == rewrite_address &&
                    rewrite_first->attempt == 1;
      if (!env.report().check(logged, "round %u: parameter store job's first fault does not match its first log entry", round) &&
          rewrite_first) {
        print_entry(*rewrite_first);
      }
      env.model.dont_care.fill(rewrite_record, 1, 4);
      env.model.dont_care.fill(rewrite_record + 0x10, 1, 8);
    } else if (!env.report().check(rewrite_first == nullptr, "round %u: parameter store job has a logged fault and none in its record",
                                   round)) {
      print_entry(*rewrite_first);
    }
  }
  uint32_t count = env.read(kRegFaultCount);
  std::printf("%zu entries read, FAULT_COUNT %u, FAULT_LOST rose by %u, FAULT_DROPPED by %u\n", seen.size(), count,
              env.read(kRegFaultLost) - lost, env.read(kRegFaultDropped) - dropped);
  env.report().check_eq(env.read(kRegFaultLost) - lost, 0, "FAULT_LOST with every entry acknowledged in time");
  env.report().check_eq(env.read(kRegFaultAck), acked, "FAULT_ACK reads back");
  env.compare_memory();
  env.check_quiet();
}

// Double-bit errors in every word of the first K chunk of two and then three
// consecutive X rows, which the array reads as requests one after another.
// Every word is logged once, and the words of one request in address order.
// Eight distinct words fit the error manager's rewrite list, so the first job
// retries and ends OK. More than eight leave the rewrite incomplete, so the
// second job retires FAILED.
void test_ecc_words(Env& env) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;
  env.mem.log_beats(true);
  unsigned unit = gemm_unit(env.build);
  unsigned chunk = env.build.pe_mults;
  const unsigned row_counts[] = {2, 3};
  for (unsigned round = 0; round < 2 && env.running(); ++round) {
    unsigned seq = 16 + env.random().below(32);
    Job job = gemm_job(env, layout, 0x2e000 + round, {make_gemm(env, seq, 4 * unit, unit)});
    const PlacedGemm& placed = job.gemms[0];
    uint64_t x = instr_memory(job.program[0]);
    uint64_t x_bytes = static_cast<uint64_t>(seq) * placed.fields.x_pitch;
    env.mem.hold_rules.push_back({false, placed.weight_addr, placed.weight_addr + placed.weight_bytes, 2, -1});
    uint32_t faults = env.read(kRegFaultCount);
    env.write(kRegFaultAck, faults);
    env.ring_doorbell();
    run_until(env, [&] { return env.mem.beat_cycles(x, x + x_bytes).size() >= x_bytes / kBeatBytes; }, 400000, "X loaded");
    env.idle(100);

    unsigned rows = row_counts[round];
    uint32_t first_row = env.random().below(seq - rows + 1);
    std::map<uint32_t, unsigned> x_words;
    for (unsigned row = 0; row < rows; ++row) {
      uint32_t start = placed.fields.x_addr + (first_row + row) * placed.fields.x_pitch;
      for (unsigned byte = 0; byte < chunk; byte += 8) x_words[start + byte] = row;
    }
    for (const auto& word : x_words) rams.flip_double(word.first);
    env.mem.hold_rules.clear();
    env.mem.release_held();
    env.wait_idle(400000);
    env.idle(200);

    std::vector<FaultEntry> log = entries_since(env, faults);
    std::map<uint32_t, unsigned> logged;
    std::map<unsigned, uint32_t> last_in_request;
    for (const FaultEntry& entry : log) {
      print_entry(entry);
      uint32_t address = static_cast<uint32_t>(entry.address);
      bool planted = entry.code == kEvEccDouble && x_words.count(address);
      if (!env.report().check(planted && entry.unit == kUnitArray && entry.attempt == 1 && entry.job == job.tag,
                              "round %u: entry at 0x%x is none of the planted X words of attempt 1", round, address))
        continue;
      ++logged[address];
      unsigned request = x_words[address];
      auto previous = last_in_request.find(request);
      env.report().check(previous == last_in_request.end() || previous->second < address,
                         "round %u: word 0x%x logged after 0x%x of the same request", round, address,
                         previous == last_in_request.end() ? 0u : previous->second);
      last_in_request[request] = address;
    }
    for (const auto& word : logged) {
      env.report().check(word.second == 1, "round %u: X word 0x%x logged %u times", round, word.first, word.second);
    }
    bool complete = logged.size() <= 8;
    std::printf("round %u: %zu X words in %u requests planted, %zu logged, rewrite %s\n", round, x_words.size(), rows,
                logged.size(), complete ? "complete" : "incomplete");
    env.report().check(logged.size() >= chunk / 8, "round %u: only %zu X words logged", round, logged.size());
    if (round == 0) env.report().check(logged.size() == 8, "round %u: %zu X words logged, not the eight that fill the rewrite list", round, logged.size());
    if (round == 1) env.report().check(!complete, "round %u: %zu X words logged, too few to pass the rewrite list", round, logged.size());
    env.write(kRegFaultAck, env.read(kRegFaultCount));

    const FaultEntry* first = nullptr;
    for (const FaultEntry& entry : log) {
      if (!entry.secondary && !first) first = &entry;
    }
    if (!env.report().check(first != nullptr, "round %u: no primary X error logged", round)) return;
    uint64_t record = env.slot_address(job.slot) + kRecordOffset;
    uint32_t want = 0x80000000u | (complete ? kStatusOk | (1u << 8) : kStatusFailed) |
                    (static_cast<uint32_t>(first->code) << 16) | (static_cast<uint32_t>(first->unit) << 24) |
                    (static_cast<uint32_t>(first->fault_class) << 28);
    env.report().check_eq(env.mem.memory.read32(record), want, "record word 0 of the job with the planted errors");
    env.report().check_eq(env.mem.memory.read32(record + 0x10), static_cast<uint32_t>(first->address), "record fault address");
    env.model.dont_care.fill(record, 1, 4);
    env.model.dont_care.fill(record + 0x10, 1, 8);
    uint32_t address = static_cast<uint32_t>(first->address);
    if (!complete) env.model.set_retry_limit(0);
    size_t results = env.results.size();
    run_model_with(env, job.slot, {0, index_of(job, kOpGemm), kEvEccDouble, kUnitArray, address});
    env.model.set_retry_limit(2);
    if (env.results.size() == results + 1) {
      env.report().check_eq(env.results[results].status, complete ? kStatusOk : kStatusFailed, "job with the planted errors");
    }
  }
  finish_checks(env);
}

// The drain writes zero into a word whose double-bit error its attempt
// reported, so a retry from a checkpoint after the word's LOAD meets a clean
// word and succeeds with RETRY_LIMIT 1. The GEMM then reads zeros there.
void test_error_rewrite(Env& env) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;
  env.mem.log_beats(true);
  env.write(kRegRetryLimit, 1);
  env.model.set_retry_limit(1);
  unsigned unit = gemm_unit(env.build);
  for (unsigned round = 0; round < 3 && env.running(); ++round) {
    unsigned seq = 16 + env.random().below(32);
    GemmCase c = make_gemm(env, seq, 2 * unit, (1 + env.random().below(2)) * unit);
    std::vector<Instr> program;
    PlacedGemm placed = place_gemm(env.build, env.both, layout.inputs, layout.weights, layout.outputs, c,
                                   kSpadActBase + 0x20000 * round, program);
    program.insert(program.begin() + 1, instr_boundary());
    program.push_back(instr_end());
    Job job = queue_program(env, layout, 0x2d000 + round, seq, program);
    uint64_t x = instr_memory(program[0]);
    uint64_t x_bytes = static_cast<uint64_t>(seq) * placed.fields.x_pitch;
    env.mem.hold_rules.push_back({false, placed.weight_addr, placed.weight_addr + placed.weight_bytes, 2, -1});
    uint32_t faults = env.read(kRegFaultCount);
    env.ring_doorbell();
    run_until(env, [&] { return env.mem.beat_cycles(x, x + x_bytes).size() >= x_bytes / kBeatBytes; }, 400000, "X loaded");
    env.idle(100);
    unsigned row = env.random().below(seq);
    unsigned column = 8 * env.random().below(c.k / 8);
    uint32_t word = placed.fields.x_addr + row * placed.fields.x_pitch + column;
    rams.flip_double(word);
    env.mem.hold_rules.clear();
    env.mem.release_held();
    env.wait_idle(400000);
    gemm_job(env, layout, 0x2d100 + round, {make_gemm(env, 16, 2 * unit, unit)});
    env.ring_doorbell();
    env.wait_idle(400000);

    expect_entries(env, faults, {{kEvEccDouble, kUnitArray, word, false, 1, job.tag}}, "double-bit error in X behind a BOUNDARY");
    // the model loads X with the rewritten word's zeros
    uint64_t source = x + static_cast<uint64_t>(row) * placed.fields.x_pitch + column;
    std::vector<uint8_t> cleared(8, 0);
    env.model.memory.write(source, cleared.data(), cleared.size());
    env.model.dont_care.fill(source, 1, 8);
    size_t first = env.results.size();
    run_model_with(env, job.slot, {0, index_of(job, kOpGemm), kEvEccDouble, kUnitArray, word});
    if (env.results.size() == first + 2) {
      env.report().check_eq(env.results[first].status, kStatusOk, "job retried after the rewrite");
      env.report().check_eq(env.results[first].retries, 1, "retries");
      env.report().check_eq(env.results[first + 1].status, kStatusOk, "job after it");
    }
  }
  finish_checks(env);
  check_windows(env, kRecoveryBound);
}

// attention steps

Instr instr_qk(uint32_t q, uint32_t s, uint32_t k, unsigned dh, unsigned qk_pitch, unsigned s_pitch, int32_t factor,
               unsigned shift) {
  Instr instr;
  instr.word[0] = kOpQk;
  instr.word[3] = q;
  instr.word[4] = s;
  instr.word[5] = k;
  instr.word[6] = dh;
  instr.word[7] = qk_pitch | (s_pitch << 16);
  instr.word[8] = static_cast<uint32_t>(factor);
  instr.word[9] = shift;
  return instr;
}

Instr instr_av(uint32_t p, uint32_t o, uint32_t v, unsigned dh, unsigned p_pitch, unsigned vo_pitch, int32_t factor,
               unsigned shift) {
  Instr instr = instr_qk(p, o, v, dh, p_pitch, vo_pitch, factor, shift);
  instr.word[0] = kOpAv;
  return instr;
}

// random rows of row_bytes in memory, loaded to the scratchpad with a 32-byte pitch
Instr random_rows(Env& env, Layout& layout, uint32_t spad, unsigned rows, unsigned row_bytes) {
  std::vector<uint8_t> data(static_cast<size_t>(rows) * row_bytes);
  for (auto& byte : data) byte = static_cast<uint8_t>(env.random().next());
  uint64_t source = layout.inputs.take(data.size());
  env.poke(source, data.data(), data.size());
  return instr_load(source, spad, row_bytes, rows, row_bytes, row_bytes);
}

Job queue_shaped(Env& env, Layout& layout, uint32_t tag, unsigned seq, unsigned hidden, unsigned heads,
                 const std::vector<Instr>& program) {
  Job job = queue_program(env, layout, tag, seq, program);
  Descriptor desc;
  desc.tag = tag;
  desc.prog = job.prog;
  desc.prog_len = static_cast<unsigned>(program.size());
  desc.mask = job.mask;
  desc.seq = seq;
  desc.hidden = hidden;
  desc.heads = heads;
  auto words = desc.words();
  for (unsigned i = 0; i < 8; ++i) env.poke32(env.slot_address(job.slot) + 4 * i, words[i]);
  return job;
}

// The only double-bit error found by a step's sub-word write: logged as the
// first fault of attempt 1 by the writing unit, at the word.
bool subword_fault(Env& env, uint32_t faults, uint32_t word, const Job& job, uint8_t writer, uint8_t& unit) {
  std::vector<FaultEntry> log = entries_since(env, faults);
  for (const FaultEntry& entry : log) print_entry(entry);
  if (!env.report().check(log.size() == 1, "%zu log entries for one planted double-bit error", log.size())) return false;
  const FaultEntry& got = log.front();
  unit = got.unit;
  return env.report().check(got.valid && got.code == kEvEccDouble && got.address == word && !got.secondary &&
                                got.attempt == 1 && got.job == job.tag && got.unit == writer,
                            "sub-word write's double-bit error: got code 0x%02x unit %u address 0x%" PRIx64
                            " secondary %d attempt %u job 0x%x, expected ECC_DOUBLE by unit %u at 0x%x, primary, "
                            "attempt 1, job 0x%x",
                            got.code, got.unit, got.address, got.secondary, got.attempt, got.job, writer, word, job.tag);
}

// A QK step whose S rows end in a partial word, with END or BOUNDARY right
// after it. A double-bit error planted in the last word of the last S row is
// met only by the read-modify-write of that row, the step's last write. The
// fault must stop the job before END or BOUNDARY lets it on, and the retry
// gives the model's S.
void late_qk(Env& env, bool boundary) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;
  env.mem.log_beats(true);
  unsigned seq = 9 + env.random().below(23);
  if (seq % 8 == 0) ++seq;
  const unsigned dh = 64;
  const uint32_t q = 0x40000, k = 0x60000, s = 0x80000;
  // S rows hold data past L, which the partial word's write must keep
  std::vector<Instr> program = {random_rows(env, layout, s, seq, 32), random_rows(env, layout, q, seq, dh),
                                random_rows(env, layout, k, seq, dh)};
  // no element clips, with |acc| at most 64 * 128 * 128
  int32_t factor = 100 + static_cast<int32_t>(env.random().below(27));
  program.push_back(instr_qk(q, s, k, dh, dh, 32, env.random().chance(30) ? -factor : factor, 20));
  uint64_t target = layout.outputs.take(32ull * seq);
  Instr store = instr_store(target, s, 32, seq, 32, 32);
  if (boundary) {
    program.push_back(instr_boundary());
    program.push_back(store);
  }
  program.push_back(instr_end());
  Job job = queue_program(env, layout, 0x2f000, seq, program);
  if (!boundary) queue_program(env, layout, 0x2f001, seq, {store, instr_end()});

  // the K rows wait until S and Q are in and the error is planted
  uint64_t s_mem = instr_memory(program[0]);
  uint64_t q_mem = instr_memory(program[1]);
  uint64_t k_mem = instr_memory(program[2]);
  env.mem.hold_rules.push_back({false, k_mem, k_mem + static_cast<uint64_t>(seq) * dh, 1, -1});
  uint32_t faults = env.read(kRegFaultCount);
  env.ring_doorbell();
  run_until(env, [&] {
    return env.mem.beat_cycles(s_mem, s_mem + 32ull * seq).size() >= seq &&
           env.mem.beat_cycles(q_mem, q_mem + static_cast<uint64_t>(seq) * dh).size() >= seq * dh / kBeatBytes;
  }, 400000, "S and Q loaded");
  env.idle(100);
  uint32_t word = s + (seq - 1) * 32 + (seq - 1) / 8 * 8;
  rams.flip_double(word);
  std::printf("L %u: double-bit error planted at 0x%05x, the last S row's partial word\n", seq, word);
  env.mem.hold_rules.clear();
  env.mem.release_held();
  env.wait_idle(400000);

  uint8_t unit = kUnitSpad;
  bool found = subword_fault(env, faults, word, job, kUnitRequant, unit);
  env.run_model([&](unsigned slot) {
    JobScript script;
    if (found && slot == job.slot) script.injections.push_back({0, index_of(job, kOpQk), kEvEccDouble, unit, word});
    return script;
  });
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "job status");
  if (found) {
    env.report().check_eq(env.results.at(1).retries, 1, "retries of the QK job");
    size_t q_beats = env.mem.beat_cycles(q_mem, q_mem + static_cast<uint64_t>(seq) * dh).size();
    env.report().check(q_beats == 2 * seq * dh / kBeatBytes,
                       "Q read in %zu beats, %u an attempt: the retry did not restart before the QK", q_beats, seq * dh / kBeatBytes);
  }
  finish_checks(env);
}

void test_late_qk_end(Env& env) { late_qk(env, false); }

void test_late_qk_boundary(Env& env) { late_qk(env, true); }

// The same for a SOFTMAX step, whose P rows of L bytes end in a partial word.
void late_softmax(Env& env, bool boundary) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;
  env.model.build_all_steps();
  env.mem.log_beats(true);
  unsigned seq = 9 + env.random().below(23);
  if (seq % 8 == 0) ++seq;
  const uint32_t s = 0x40000, p = 0x80000;
  std::vector<uint8_t> table = exp_table();
  uint64_t exp_mem = layout.inputs.take(table.size());
  env.poke(exp_mem, table.data(), table.size());
  // P rows hold data past L, which the partial word's write must keep
  std::vector<Instr> program = {instr_load_param(exp_mem, kParamExp, 256), random_rows(env, layout, p, seq, 32),
                                random_rows(env, layout, s, seq, 32)};
  Instr softmax;
  softmax.word[0] = kOpSoftmax;
  softmax.word[3] = s;
  softmax.word[4] = p;
  softmax.word[7] = 32 | (32u << 16);
  program.push_back(softmax);
  uint64_t target = layout.outputs.take(32ull * seq);
  Instr store = instr_store(target, p, 32, seq, 32, 32);
  if (boundary) {
    program.push_back(instr_boundary());
    program.push_back(store);
  }
  program.push_back(instr_end());
  Job job = queue_program(env, layout, 0x2f200, seq, program);
  if (!boundary) queue_program(env, layout, 0x2f201, seq, {store, instr_end()});

  // the S rows wait until P is in and the error is planted
  uint64_t p_mem = instr_memory(program[1]);
  uint64_t s_mem = instr_memory(program[2]);
  env.mem.hold_rules.push_back({false, s_mem, s_mem + 32ull * seq, 1, -1});
  uint32_t faults = env.read(kRegFaultCount);
  env.ring_doorbell();
  run_until(env, [&] { return env.mem.beat_cycles(p_mem, p_mem + 32ull * seq).size() >= seq; }, 400000, "P loaded");
  env.idle(100);
  uint32_t word = p + (seq - 1) * 32 + (seq - 1) / 8 * 8;
  rams.flip_double(word);
  std::printf("L %u: double-bit error planted at 0x%05x, the last P row's partial word\n", seq, word);
  env.mem.hold_rules.clear();
  env.mem.release_held();
  env.wait_idle(400000);

  uint8_t unit = kUnitSpad;
  bool found = subword_fault(env, faults, word, job, kUnitSoftmax, unit);
  env.run_model([&](unsigned slot) {
    JobScript script;
    if (found && slot == job.slot) script.injections.push_back({0, index_of(job, kOpSoftmax), kEvEccDouble, unit, word});
    return script;
  });
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "job status");
  if (found) {
    env.report().check_eq(env.results.at(1).retries, 1, "retries of the SOFTMAX job");
    size_t s_beats = env.mem.beat_cycles(s_mem, s_mem + 32ull * seq).size();
    env.report().check(s_beats == 2 * seq, "S read in %zu beats, %u an attempt: the retry did not restart before the SOFTMAX",
                       s_beats, seq);
  }
  finish_checks(env);
}

void test_late_softmax_end(Env& env) { late_softmax(env, false); }

void test_late_softmax_boundary(Env& env) { late_softmax(env, true); }

// Hidden 192 with 16 heads gives AV 12-byte O rows that start 4 bytes into a
// word, which only sub-word writes reach. A double-bit error planted there is
// found by the write, the drain rewrites the word, and the retry succeeds
// with RETRY_LIMIT 1. With heads, V and O are the columns of an odd head in
// rows of the hidden size, otherwise V is a separate aligned tensor.
void subword_rewrite(Env& env, bool heads) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;
  env.write(kRegRetryLimit, 1);
  env.model.set_retry_limit(1);
  const unsigned hidden = 192, head_count = 16, dh = hidden / head_count;
  for (unsigned round = 0; round < 3 && env.running(); ++round) {
    unsigned seq = 8 + env.random().below(25);
    uint32_t base = kSpadActBase + 0x20000 * round;
    unsigned head = heads ? 1 + 2 * env.random().below(head_count / 2) : 0;
    unsigned pitch = heads ? hidden : 32;
    uint32_t p = base, v = base + 0x4000 + dh * head, o = base + 0x8000 + (heads ? dh * head : 4);
    uint32_t v_row = base + 0x4000, o_row = base + 0x8000;
    std::vector<Instr> program = {random_rows(env, layout, p, seq, 32), random_rows(env, layout, v_row, seq, pitch)};
    // no element clips, with |acc| at most 32 * 255 * 128
    program.push_back(instr_av(p, o, v, dh, 32, pitch, 100 + static_cast<int32_t>(env.random().below(27)), 20));
    uint64_t target = layout.outputs.take(static_cast<uint64_t>(pitch) * seq);
    program.push_back(instr_store(target, o_row, pitch, seq, pitch, pitch));
    program.push_back(instr_end());
    Job job = queue_shaped(env, layout, 0x2f100 + round, seq, hidden, head_count, program);

    uint32_t word = (o + pitch * env.random().below(seq)) & ~7u;
    rams.flip_double(word);
    std::printf("round %u: L %u, head %u, double-bit error planted at 0x%05x, which AV writes in part\n", round, seq, head, word);
    uint32_t faults = env.read(kRegFaultCount);
    env.ring_doorbell();
    env.wait_idle(400000);

    uint8_t unit = kUnitSpad;
    bool found = subword_fault(env, faults, word, job, kUnitRequant, unit);
    size_t first = env.results.size();
    env.run_model([&](unsigned slot) {
      JobScript script;
      if (found && slot == job.slot) script.injections.push_back({0, index_of(job, kOpAv), kEvEccDouble, unit, word});
      return script;
    });
    if (env.results.size() == first + 1) {
      env.report().check_eq(env.results[first].status, kStatusOk, "AV job after the rewrite");
      env.report().check_eq(env.results[first].retries, 1, "retries of the AV job");
    }
  }
  finish_checks(env);
  check_windows(env, kRecoveryBound);
}

void test_subword_rewrite(Env& env) { subword_rewrite(env, false); }

void test_subword_heads(Env& env) { subword_rewrite(env, true); }

// Where the planted word of an AV head slice lies and what it shares. A slice
// of an odd head starts 4 bytes into a word that it shares with the end of
// the head before it, and a slice of an even head ends 4 bytes into a word
// that it shares with the start of the next head.
enum SharedKind : unsigned { kSharedWritten = 0, kSharedStart = 1, kSharedEnd = 2 };

const char* shared_name(unsigned kind) {
  static const char* names[] = {"start, the head before written by AV in the same attempt",
                                "start, the head before loaded ahead of the BOUNDARY",
                                "end, the next head loaded ahead of the BOUNDARY"};
  return names[kind];
}

// the first requantizer write granted from a cycle on whose 64-byte window holds the word
uint64_t rqw_grant(uint64_t from, uint32_t word) {
  for (const TraceRecord& record : top_trace().records) {
    if (record.kind == kTraceRqwWrite && record.cycle >= from && record.address <= word && word < record.address + 64) {
      return record.cycle;
    }
  }
  return 0;
}

// Hidden 192 with 16 heads: an AV head slice of 12 bytes shares a word of
// each O row with a neighbouring head. The O rows are loaded with random
// bytes first, and a STORE of 64 KiB runs beside the AV with its write
// responses held, so that its later bursts are still to be issued when the
// fault is posted. An error planted in the shared word of a random row just
// before the AV meets it only through the read-modify-write of that row.
void subword_shared(Env& env, bool single) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;
  env.mem.log_beats(true);
  // the held write responses must not time out before the fault they wait for
  env.write(kRegAxiTimeout, 20000);
  const unsigned hidden = 192, head_count = 16, dh = hidden / head_count, pitch = hidden;
  const unsigned bulk_rows = 64, bulk_bytes = 1024;

  for (unsigned round = 0; round < 6 && env.running(); ++round) {
    unsigned kind = round % 3;
    unsigned seq = 8 + env.random().below(25);
    unsigned head = kind == kSharedEnd ? 2 * env.random().below(head_count / 2) : 1 + 2 * env.random().below(head_count / 2);
    unsigned row = env.random().below(seq);
    uint32_t base = kSpadActBase + 0x20000 * round;
    uint32_t p0 = base, p1 = base + 0x1000, v_row = base + 0x4000, o_row = base + 0x8000, bulk = base + 0x10000;
    uint32_t row_start = o_row + row * pitch;
    uint32_t word = kind == kSharedEnd ? row_start + dh * head + 8 : row_start + dh * head - 4;
    uint32_t neighbour = kind == kSharedEnd ? word + 4 : word;
    size_t bulk_issued = 0;

    Instr prefill = random_rows(env, layout, o_row, seq, pitch);
    std::vector<Instr> program = {prefill};
    if (kind != kSharedWritten) program.push_back(instr_boundary());
    program.push_back(random_rows(env, layout, v_row, seq, pitch));
    program.push_back(random_rows(env, layout, p0, seq, 32));
    // no element clips, with |acc| at most 32 * 255 * 128
    int32_t factor = 100 + static_cast<int32_t>(env.random().below(27));
    if (kind == kSharedWritten) {
      program.push_back(instr_av(p0, o_row + dh * (head - 1), v_row + dh * (head - 1), dh, 32, pitch, factor, 20));
    }
    uint64_t bulk_mem = layout.outputs.take(static_cast<uint64_t>(bulk_rows) * bulk_bytes);
    program.push_back(instr_store(bulk_mem, bulk, bulk_bytes, bulk_rows, bulk_bytes, bulk_bytes));
    Instr gate = random_rows(env, layout, p1, seq, 32);
    program.push_back(gate);
    program.push_back(instr_av(p1, o_row + dh * head, v_row + dh * head, dh, 32, pitch, factor, 20));
    uint64_t target = layout.outputs.take(static_cast<uint64_t>(pitch) * seq);
    program.push_back(instr_store(target, o_row, pitch, seq, pitch, pitch));
    program.push_back(instr_end());
    Job job = queue_shaped(env, layout, 0x2f300 + round, seq, hidden, head_count, program);
    int av = index_of(job, kOpAv, kind == kSharedWritten ? 1 : 0);

    // the P rows of the faulting AV and the bulk STORE's write responses wait
    uint64_t prefill_mem = instr_memory(prefill);
    uint64_t prefill_bytes = static_cast<uint64_t>(pitch) * seq;
    uint64_t gate_mem = instr_memory(gate);
    uint64_t bulk_end = bulk_mem + static_cast<uint64_t>(bulk_rows) * bulk_bytes;
    env.mem.hold_rules.push_back({false, gate_mem, gate_mem + 32ull * seq, 1, -1});
    env.mem.hold_rules.push_back({true, bulk_mem, bulk_end, 3, -1});
    uint32_t faults = env.read(kRegFaultCount);
    uint32_t corrected = env.read(kRegEccCorr);
    size_t windows = env.fault_windows.size();
    size_t writes = env.writes.size();
    uint64_t rung = env.now();
    env.ring_doorbell();

    size_t held = env.mem.held_addresses.size();
    auto gate_held = [&] {
      for (size_t i = held; i < env.mem.held_addresses.size(); ++i) {
        if (env.mem.held_addresses[i] >= gate_mem && env.mem.held_addresses[i] < gate_mem + 32ull * seq) return true;
      }
      return false;
    };
    bool ready = run_until(env, [&] {
      return gate_held() &&
             env.mem.beat_cycles(prefill_mem, prefill_mem + prefill_bytes).size() >= prefill_bytes / kBeatBytes &&
             (kind != kSharedWritten || rqw_grant(rung, word) != 0);
    }, 400000, "O rows loaded and the gate held");
    env.idle(200);
    uint64_t planted = env.now();
    if (single) {
      rams.flip_single(word);
    } else {
      rams.flip_double(word);
    }
    std::printf("round %u: L %u, head %u, row %u, %s-bit error planted at 0x%05x at cycle %" PRIu64 ", slice %s\n", round,
                seq, head, row, single ? "single" : "double", word, planted, shared_name(kind));
    std::fflush(stdout);
    env.mem.hold_rules.erase(env.mem.hold_rules.begin());
    env.mem.release_held(false, gate_mem, gate_mem + 32ull * seq);
    if (single) {
      env.mem.hold_rules.clear();
      env.mem.release_held();
    } else if (ready) {
      run_until(env, [&] { return env.fault_windows.size() > windows; }, 2 * kRecoveryBound, "double-bit error posted");
      // a burst moves at most 256 bytes, so fewer than 256 bursts leave part of the bulk STORE
      bulk_issued = 0;
      for (size_t i = writes; i < env.writes.size(); ++i) {
        if (env.writes[i].id == 3 && env.writes[i].address >= bulk_mem && env.writes[i].address < bulk_end) ++bulk_issued;
      }
      env.mem.hold_rules.clear();
      env.mem.release_held();
    }
    env.wait_idle(400000);
    env.mem.hold_rules.clear();
    env.mem.release_held();

    std::vector<uint8_t> bytes(8);
    env.mem.memory.read(target + (word - o_row), bytes.data(), bytes.size());
    uint64_t grant = rqw_grant(planted, word);
    if (single) {
      uint32_t counted = env.read(kRegEccCorr) - corrected;
      uint32_t last = env.read(kRegEccAddr);
      std::printf("  ECC_CORR rose by %u, ECC_ADDR 0x%05x, requantizer write granted at cycle %" PRIu64 "\n", counted,
                  last, grant);
      env.report().check_eq(counted, 1, "ECC_CORR rise for one single-bit error in a shared word");
      env.report().check_eq(last, word, "ECC_ADDR");
      env.report().check_eq(env.read(kRegFaultCount), faults, "FAULT_COUNT after a single-bit error");
      env.report().check(grant != 0, "round %u: no requantizer write of the word after the flip", round);
    } else {
      env.report().check_eq(env.read(kRegEccCorr), corrected, "ECC_CORR after a double-bit error only");
      expect_entries(env, faults, {{kEvEccDouble, kUnitRequant, word, false, 1, job.tag}}, "double-bit error in a shared word");
      if (env.report().check(env.fault_windows.size() == windows + 1, "round %u: fault interrupt seen %zu times", round,
                             env.fault_windows.size() - windows)) {
        const FaultWindow& window = env.fault_windows[windows];
        std::printf("  requantizer write granted at cycle %" PRIu64 ", fault posted %" PRIu64
                    " cycles later, port quiet %" PRIu64 " cycles after that, %zu bulk STORE bursts issued by then\n",
                    grant, window.posted - grant, window.quiet - window.posted, bulk_issued);
        env.report().check(grant != 0 && grant < window.posted && window.posted - grant <= kRecoveryBound,
                           "round %u: fault posted at cycle %" PRIu64 ", requantizer write of the word at %" PRIu64, round,
                           window.posted, grant);
        env.report().check(bulk_issued < bulk_rows * bulk_bytes / 256, "round %u: the bulk STORE had no burst left to gate",
                           round);
      }

      // the retried attempt loads again only what follows its checkpoint
      size_t prefill_beats = env.mem.beat_cycles(prefill_mem, prefill_mem + prefill_bytes).size();
      size_t attempts = kind == kSharedWritten ? 2 : 1;
      env.report().check(prefill_beats == attempts * prefill_bytes / kBeatBytes,
                         "round %u: O rows read in %zu beats, %" PRIu64 " an attempt, expected %zu attempts", round,
                         prefill_beats, prefill_bytes / kBeatBytes, attempts);
      if (kind != kSharedWritten) {
        // the rewrite left the word zero, and the retry writes back only the slice
        std::vector<uint8_t> cleared(8, 0);
        uint64_t source = prefill_mem + (word - o_row);
        env.model.memory.write(source, cleared.data(), cleared.size());
        env.model.dont_care.fill(source, 1, 8);
      }
    }
    std::printf("  stored word: ");
    for (uint8_t byte : bytes) std::printf("%02x", byte);
    std::printf(", bytes %u to %u outside the slice\n", neighbour - word, neighbour - word + 3);

    size_t first = env.results.size();
    env.run_model([&](unsigned slot) {
      JobScript script;
      if (!single && slot == job.slot) script.injections.push_back({0, av, kEvEccDouble, kUnitRequant, word});
      return script;
    });
    env.report().check(env.results.size() == first + 1, "round %u: %zu jobs retired by the model", round,
                       env.results.size() - first);
    uint32_t record = env.mem.memory.read32(env.slot_address(job.slot) + kRecordOffset);
    env.report().check_eq(record & 0xffff, kStatusOk | (single ? 0u : 1u << 8), "status and retries in the AV job's record");
    std::vector<uint8_t> want(8);
    env.model.memory.read(target + (word - o_row), want.data(), want.size());
    bool kept = std::equal(bytes.begin() + (neighbour - word), bytes.begin() + (neighbour - word) + 4,
                           want.begin() + (neighbour - word));
    env.report().check(kept, "round %u: the bytes of the word outside the slice differ from the model", round);
    env.compare_memory();
  }
  finish_checks(env);
  if (!single) check_windows(env, kRecoveryBound);
}

void test_subword_shared(Env& env) { subword_shared(env, false); }

void test_subword_shared_single(Env& env) { subword_shared(env, true); }

// A step that reads nothing of a long LOAD starts while the LOAD's reads are
// still outstanding, for a GEMM and for a QK, which reads no memory of its
// own. The GEMM's weight reads compete with the LOAD's at the port.
uint64_t overlapped_start(Env& env, Layout& layout, uint32_t tag, std::vector<Instr> program, unsigned insert_at,
                          unsigned seq, const char* step) {
  const unsigned rows = 256, row_bytes = 512;
  std::vector<uint8_t> data(rows * row_bytes);
  for (auto& byte : data) byte = static_cast<uint8_t>(env.random().next());
  uint64_t source = layout.inputs.take(data.size());
  env.poke(source, data.data(), data.size());
  uint64_t target = layout.outputs.take(data.size());
  uint32_t spad = 0xc0000;
  program.insert(program.begin() + insert_at, instr_load(source, spad, row_bytes, rows, row_bytes, row_bytes));
  program.push_back(instr_store(target, spad, row_bytes, rows, row_bytes, row_bytes));
  program.push_back(instr_end());
  queue_program(env, layout, tag, seq, program);

  uint32_t busy = env.read(kRegArrayBusy);
  env.ring_doorbell();
  uint64_t started = 0;
  uint64_t start = env.now();
  while (env.running() && env.now() - start < 400000) {
    if (env.read(kRegArrayBusy) != busy) {
      started = env.now();
      break;
    }
  }
  env.wait_idle(800000);
  std::vector<uint64_t> beats = env.mem.beat_cycles(source, source + data.size());
  uint64_t load_first = beats.empty() ? 0 : beats.front();
  uint64_t load_last = beats.empty() ? 0 : beats.back();
  std::printf("%s: long LOAD read from cycle %" PRIu64 " to %" PRIu64 ", ARRAY_BUSY seen rising by cycle %" PRIu64 "\n", step,
              load_first, load_last, started);
  env.report().check(beats.size() == data.size() / kBeatBytes, "long LOAD: %zu beats", beats.size());
  env.report().check(started != 0 && started < load_last,
                     "the %s did not start before the long LOAD's last read beat (array busy by %" PRIu64
                     ", last beat %" PRIu64 ")",
                     step, started, load_last);
  return started;
}

void test_load_overlap(Env& env) {
  bring_up(env);
  Layout layout;
  env.mem.log_beats(true);
  env.lite_gap = 0;
  unsigned unit = gemm_unit(env.build);
  GemmCase c = make_gemm(env, 64, 2 * unit, 4 * unit);
  std::vector<Instr> program;
  PlacedGemm placed = place_gemm(env.build, env.both, layout.inputs, layout.weights, layout.outputs, c, kSpadActBase, program);
  overlapped_start(env, layout, 0x2b000, program, 1, c.seq, "GEMM");

  const unsigned seq = 32, dh = 64;
  const uint32_t q = 0x40000, k = 0x60000, s = 0x80000;
  uint64_t scores = layout.outputs.take(32ull * seq);
  program = {random_rows(env, layout, q, seq, dh), random_rows(env, layout, k, seq, dh),
             instr_qk(q, s, k, dh, dh, 32, 100 + static_cast<int32_t>(env.random().below(27)), 20),
             instr_store(scores, s, 32, seq, 32, 32)};
  overlapped_start(env, layout, 0x2b001, program, 2, seq, "QK");

  env.run_model();
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "job status");
  env.lite_gap = 3;
  finish_checks(env);
}

}  // namespace

const CaseEntry kEccPrefetch("ecc_prefetch", test_ecc_prefetch);
const CaseEntry kSlverrDrain("slverr_drain", test_slverr_drain);
const CaseEntry kRstNMidjob("rst_n_midjob", test_rst_n_traffic);
const CaseEntry kEngineResetMidjob("engine_reset_midjob", test_engine_reset_traffic);
const CaseEntry kRecovery("recovery", test_recovery);
const CaseEntry kLateEnd("late_end", test_late_end);
const CaseEntry kLateBoundary("late_boundary", test_late_boundary);
const CaseEntry kFetchAbort("fetch_abort", test_fetch_abort);
const CaseEntry kFetchWatchdog("fetch_watchdog", test_fetch_watchdog);
const CaseEntry kDrainEvents("drain_events", test_drain_events);
const CaseEntry kDrainEventsEcc("drain_events_ecc", test_drain_events_ecc);
const CaseEntry kFetchRetry("fetch_retry", test_fetch_retry);
const CaseEntry kFetchFail("fetch_fail", test_fetch_fail);
const CaseEntry kEccSingleRandom("ecc_single_random", test_ecc_single_random);
const CaseEntry kLoadOverlap("load_overlap", test_load_overlap);
const CaseEntry kFaultAccounting("fault_accounting", test_fault_accounting);
const CaseEntry kErrorRewrite("error_rewrite", test_error_rewrite);
const CaseEntry kEccWords("ecc_words", test_ecc_words);
const CaseEntry kLateQkEnd("late_qk_end", test_late_qk_end);
const CaseEntry kLateQkBoundary("late_qk_boundary", test_late_qk_boundary);
const CaseEntry kSubwordRewrite("subword_rewrite", test_subword_rewrite);
const CaseEntry kSubwordHeads("subword_heads", test_subword_heads);
const CaseEntry kSubwordShared("subword_shared", test_subword_shared);
const CaseEntry kSubwordSharedSingle("subword_shared_single", test_subword_shared_single);
const CaseEntry kLateSoftmaxEnd("late_softmax_end", test_late_softmax_end);
const CaseEntry kLateSoftmaxBoundary("late_softmax_boundary", test_late_softmax_boundary);

}  // namespace smn
