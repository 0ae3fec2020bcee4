#include <algorithm>
#include <functional>
#include <string>

#include "ctrl_env.h"
#include "smn_regs.h"

using namespace ctrl;

namespace {

constexpr uint32_t kIdValue = SMN_ID_VALUE;

// the header's full value must be its own fields, and the block code ASCII "SMN"
static_assert(SMN_ID_BLOCK_CODE == ((uint32_t{'S'} << 16) | (uint32_t{'M'} << 8) | uint32_t{'N'}), "ID block code");
static_assert(SMN_ID_VALUE == ((SMN_ID_BLOCK_CODE << SMN_ID_BLOCK_SHIFT) | (SMN_VERSION_MAJOR << SMN_ID_MAJOR_SHIFT) |
                               (SMN_VERSION_MINOR << SMN_ID_MINOR_SHIFT)),
              "ID value and fields");
static_assert((SMN_ID_BLOCK_MASK | SMN_ID_MAJOR_MASK | SMN_ID_MINOR_MASK) == 0xffffffffu &&
                  (SMN_ID_BLOCK_MASK & (SMN_ID_MAJOR_MASK | SMN_ID_MINOR_MASK)) == 0 &&
                  (SMN_ID_MAJOR_MASK & SMN_ID_MINOR_MASK) == 0,
              "ID field masks");
constexpr uint32_t kBuildValue = (2048u << 16) | (32u << 8) | 32u;

struct Field {
  uint32_t offset;
  uint32_t mask;
  uint32_t reset;
};

// read-write registers other than CTRL and RING_TAIL, with their field masks
const Field kRwFields[] = {
    {kRingBaseLo, 0xffffffc0u, 0},
    {kRingBaseHi, 0x000000ffu, 0},
    {kRingSize, 0x0000ffffu, 0},
    {kRetryLimit, 0x000000ffu, 2},
    {kWatchdog, 0xffffffffu, 0},
    {kAxiTimeout, 0xffffffffu, 4096},
    {kIrqEnable, 0x00000003u, 0},
    {kCoalCount, 0x0000ffffu, 1},
    {kCoalTimeout, 0xffffffffu, 0},
    {kFaultSel, 0x0000000fu, 0},
    {kFaultAck, 0xffffffffu, 0},
};

const uint32_t kReadOnly[] = {kId,        kBuild,       kStatus,      kRingHead,   kLastStatus,
                              kLastTag,   kJobsDone,    kSatTotal,    kEccCorr,    kEccAddr,
                              kArrayBusy, kGemmCycles,  kJobCycles,   kFaultCount, kFaultInfo,
                              kFaultAddrLo, kFaultAddrHi, kFaultJob,  kFaultLost,  kFaultDropped};

const uint32_t kUnmapped[] = {0x064, 0x068, 0x07c, 0x0a4, 0x100, 0x800, 0xffc};

uint32_t strobe_mask(uint8_t strobe) {
  uint32_t mask = 0;
  for (unsigned b = 0; b < 4; ++b) {
    if ((strobe >> b) & 1) mask |= 0xffu << (8 * b);
  }
  return mask;
}

void wait_sweep(Env& env) {
  env.until([&] { return (env.read(kStatus) & kStatSweepDone) != 0; }, 2000, "initial sweep");
}

void bring_up(Env& env, unsigned ring_size) {
  env.reset(5);
  wait_sweep(env);
  uint64_t base = (env.rng().next() & 0xfeffffffc0ull) | 0x100000000ull;
  env.setup_ring(base, ring_size);
  env.write(kCtrl, kCtrlEnable);
}

uint32_t next_tag(Env& env) { return static_cast<uint32_t>(env.rng().next()) | 1u; }

// runs one job to retirement and returns its slot
unsigned run_one(Env& env, const Descriptor& desc, const JobPlan& plan) {
  unsigned slot = env.tail();
  size_t before = env.retirements().size();
  env.submit(desc, plan);
  env.doorbell();
  env.wait_retirements(before + 1, 50000);
  return slot;
}

void check_retirement(Env& env, size_t index, uint8_t status, uint32_t tag, uint8_t retries,
                      uint8_t fault_code, uint8_t fault_unit, const char* what) {
  auto& list = env.retirements();
  if (!env.report().check(index < list.size(), "%s: no retirement %zu", what, index)) return;
  const Retirement& got = list[index];
  env.report().check(got.status == status && got.tag == tag && got.retries == retries &&
                         got.fault_code == fault_code && got.fault_unit == fault_unit,
                     "%s: retired status %u tag 0x%08x retries %u fault 0x%02x unit %u, expected "
                     "status %u tag 0x%08x retries %u fault 0x%02x unit %u",
                     what, got.status, got.tag, got.retries, got.fault_code, got.fault_unit, status,
                     tag, retries, fault_code, fault_unit);
}

void check_last(Env& env, uint8_t status, uint8_t retries, uint8_t code, uint8_t unit,
                uint32_t tag, const char* what) {
  uint32_t want = status | (retries << 8) | (code << 16) | ((unit & 0xfu) << 24);
  env.check_reg(kLastStatus, want, what);
  env.check_reg(kLastTag, tag, what);
}

// register map
void test_regs(Env& env) {
  smn::Report& report = env.report();
  env.set_counters(false);
  env.set_backpressure(0);

  // an access in the first cycle after reset
  env.reset(6);
  uint64_t first = env.now();
  env.read_nowait(kId);
  env.write_nowait(kWatchdog, 0x1234);
  env.cycle();
  report.check(env.last_ar_accept() == first, "read not accepted in the first cycle after reset");
  report.check(env.last_aw_accept() == first, "write not accepted in the first cycle after reset");
  env.until([&] { return !env.port_busy(); }, 100, "first accesses");
  report.check(!env.read_results().empty() && env.read_results().back() == kIdValue,
               "ID read in the first cycle after reset");
  env.read_results().clear();
  env.check_reg(kWatchdog, 0x1234, "WATCHDOG written in the first cycle");

  // reset values
  env.reset(3);
  env.check_reg(kStatus, 0, "STATUS reset");
  env.check_reg(kId, kIdValue, "ID");
  uint32_t id = env.read(kId);
  report.check(SMN_ID_BLOCK(id) == SMN_ID_BLOCK_CODE, "ID block code 0x%06x", SMN_ID_BLOCK(id));
  report.check(SMN_ID_MAJOR(id) == SMN_VERSION_MAJOR && SMN_ID_MINOR(id) == SMN_VERSION_MINOR,
               "ID version %u.%u, header %u.%u", SMN_ID_MAJOR(id), SMN_ID_MINOR(id), SMN_VERSION_MAJOR,
               SMN_VERSION_MINOR);
  env.check_reg(kBuild, kBuildValue, "BUILD");
  env.check_reg(kCtrl, 0, "CTRL reset");
  env.check_reg(kRingTail, 0, "RING_TAIL reset");
  for (const Field& field : kRwFields) env.check_reg(field.offset, field.reset, "reset value");
  for (uint32_t offset : kReadOnly) {
    if (offset == kId || offset == kBuild || offset == kStatus) continue;
    env.check_reg(offset, 0, "read-only reset value");
  }
  env.check_reg(kIrqStatus, 0, "IRQ_STATUS reset");
  wait_sweep(env);
  env.check_reg(kStatus, kStatSweepDone, "STATUS after the sweep");

  // read-write fields with byte strobes
  for (const Field& field : kRwFields) {
    uint32_t model = field.reset;
    for (int i = 0; i < 12; ++i) {
      uint32_t data = static_cast<uint32_t>(env.rng().next());
      uint8_t strobe = static_cast<uint8_t>(i < 2 ? 0xf : env.rng().below(16));
      env.write(field.offset, data, strobe);
      uint32_t mask = strobe_mask(strobe) & field.mask;
      model = (model & ~mask) | (data & mask);
      env.check_reg(field.offset, model, "read-write field");
    }
  }
  env.write(kRingSize, 0);
  env.write(kFaultAck, 0);
  env.write(kAxiTimeout, 0x0badf00d);
  report.check_eq(env.dut()->cfg_axi_timeout, 0x0badf00d, "time-out passed to the DMA");

  // read-only and unmapped offsets
  for (uint32_t offset : kReadOnly) {
    uint32_t before = env.read(offset);
    env.write(offset, 0xffffffffu);
    env.check_reg(offset, before, "read-only register after a write");
  }
  for (uint32_t offset : kUnmapped) {
    env.write(offset, 0xffffffffu);
    env.check_reg(offset, 0, "unmapped offset");
  }

  // a read in the cycle of a write to the same register sees the old value
  env.write(kWatchdog, 0x1111);
  env.write_nowait(kWatchdog, 0x2222);
  env.read_nowait(kWatchdog);
  env.until([&] { return !env.port_busy(); }, 100, "write and read together");
  report.check(env.last_ar_accept() == env.last_aw_accept(), "read and write not taken together");
  report.check(!env.read_results().empty() && env.read_results().back() == 0x1111,
               "read in the cycle of the write returned 0x%08x",
               env.read_results().empty() ? 0 : env.read_results().back());
  env.read_results().clear();
  env.check_reg(kWatchdog, 0x2222, "write after the same-cycle read");

  // ring registers follow the enable and size rules
  env.write(kRingSize, 8);
  env.write(kRingTail, 7);
  env.check_reg(kRingTail, 7, "RING_TAIL below the size");
  env.write(kRingTail, 8);
  env.check_reg(kRingTail, 7, "RING_TAIL at the size is ignored");
  env.write(kRingTail, 0x0500, 0x2);
  env.check_reg(kRingTail, 7, "RING_TAIL strobed past the size is ignored");
  env.write(kRingTail, 3, 0x1);
  env.check_reg(kRingTail, 3, "RING_TAIL low byte");
  env.write(kRingSize, 8);
  env.check_reg(kRingTail, 0, "RING_TAIL after a size write");
  env.write(kRingBaseLo, 0x12345678);
  env.write(kRingBaseHi, 0);
  env.write(kCtrl, kCtrlEnable);
  env.check_reg(kCtrl, kCtrlEnable, "CTRL enable");
  env.write(kRingBaseLo, 0xabcdef00);
  env.write(kRingBaseHi, 0x55);
  env.write(kRingSize, 2);
  env.check_reg(kRingBaseLo, 0x12345640, "RING_BASE_LO write while enabled");
  env.check_reg(kRingBaseHi, 0, "RING_BASE_HI write while enabled");
  env.check_reg(kRingSize, 8, "RING_SIZE write while enabled");
  env.write(kCtrl, 0);
  env.write(kRingSize, 4);
  env.check_reg(kRingSize, 4, "RING_SIZE written while disabled");
  env.check_reg(kRingHead, 0, "RING_HEAD after a size write");

  // write-one-to-start bits
  env.write(kCtrl, kCtrlAbort);
  env.check_reg(kCtrl, 0, "CTRL after ABORT");
  env.check_reg(kJobsDone, 0, "ABORT with no job");
  env.write(kCtrl, kCtrlEngineReset);
  env.check_reg(kCtrl, 0, "CTRL after ENGINE_RESET");
  uint32_t status = env.read(kStatus);
  report.check((status & kStatResetting) != 0, "RESETTING not set by ENGINE_RESET (0x%x)", status);
  env.until([&] { return env.read(kStatus) == kStatSweepDone; }, 2000, "engine reset");
  report.check_eq(env.engine_resets(), 1, "engine reset pulses");
  env.check_reg(kRingSize, 4, "RING_SIZE kept through an engine reset");
  env.check_reg(kWatchdog, 0x2222, "WATCHDOG kept through an engine reset");

  // fault interrupt, set by a logged fault and cleared by a write of one
  env.write(kIrqEnable, kIrqFault);
  env.inject(3, kEccSingle, kUnitSpad, 0x40);
  env.run(4);
  env.check_reg(kIrqStatus, 0, "a corrected event is not logged");
  env.inject_logged(3, kScrubDouble, kUnitScrubber, 0x100208,
                    {kUnitScrubber, 1, true, kScrubDouble, 0, 0x100208, 0});
  env.run(3);
  report.check(env.dut()->irq_fault, "irq_fault after a logged fault");
  env.check_reg(kIrqStatus, kIrqFault, "IRQ_STATUS after a logged fault");
  env.write(kIrqStatus, 0);
  env.check_reg(kIrqStatus, kIrqFault, "IRQ_STATUS after writing zero");
  env.write(kIrqStatus, kIrqDone);
  env.check_reg(kIrqStatus, kIrqFault, "IRQ_STATUS after clearing the other bit");
  env.write(kIrqStatus, kIrqFault);
  env.check_reg(kIrqStatus, 0, "IRQ_STATUS after clearing FAULT");
  report.check(!env.dut()->irq_fault, "irq_fault after the clear");

  // a clear in the cycle the block sets the bit leaves it set
  env.inject_logged(3, kScrubDouble, kUnitScrubber, 0x100210,
                    {kUnitScrubber, 1, true, kScrubDouble, 0, 0x100210, 0});
  env.cycle();
  uint64_t logged = env.now();
  env.write_nowait(kIrqStatus, kIrqFault);
  env.cycle();
  report.check(env.last_aw_accept() == logged, "clear not written in the cycle of the log");
  env.until([&] { return !env.port_busy(); }, 100, "clear");
  env.check_reg(kIrqStatus, kIrqFault, "IRQ_STATUS cleared in the cycle it was set");
  env.write(kIrqStatus, kIrqFault);
  env.check_log("scrubber fault");
  env.write(kFaultSel, 5);
  env.check_reg(kFaultInfo, 0, "FAULT_INFO of an unwritten entry");
  env.check_reg(kStatus, kStatSweepDone, "STATUS after a logged fault");
}

// ring, doorbell, records, counters and coalescing
void test_ring(Env& env) {
  smn::Report& report = env.report();
  unsigned size = 2 + env.rng().below(7);
  bring_up(env, size);
  env.write(kIrqEnable, kIrqDone | kIrqFault);

  // batches that fill the ring and wrap it
  size_t index = 0;
  for (int batch = 0; batch < 4; ++batch) {
    unsigned count = batch == 0 ? size - 1 : 1 + env.rng().below(size - 1);
    std::vector<std::pair<unsigned, uint32_t>> jobs;
    for (unsigned j = 0; j < count; ++j) {
      uint32_t tag = next_tag(env);
      JobPlan plan;
      plan.run_cycles = 5 + env.rng().below(60);
      jobs.push_back({env.tail(), tag});
      env.submit(legal_descriptor(env.rng(), tag), plan);
      if (env.rng().chance(50)) env.doorbell();
    }
    env.doorbell();
    env.wait_retirements(index + count, 100000);
    for (auto& job : jobs) {
      check_retirement(env, index, kOk, job.second, 0, 0, 0, "ring job");
      env.check_record(job.first, kOk, 0, job.second, 0, 0, 0, "ring job");
      ++index;
    }
    env.check_reg(kRingHead, env.tail(), "RING_HEAD after a batch");
  }

  // an empty ring fetches nothing
  uint64_t fetches = env.fetch_requests();
  env.run(200);
  report.check_eq(env.fetch_requests(), fetches, "fetches from an empty ring");

  // doorbell while a descriptor fetch is in flight
  env.set_fetch_latency(40);
  uint32_t tag_a = next_tag(env);
  uint32_t tag_b = next_tag(env);
  env.submit(legal_descriptor(env.rng(), tag_a), JobPlan());
  env.doorbell();
  env.until([&] { return env.dut()->job_active != 0; }, 1000, "job start");
  env.submit(legal_descriptor(env.rng(), tag_b), JobPlan());
  env.doorbell();
  env.wait_retirements(index + 2, 20000);
  check_retirement(env, index++, kOk, tag_a, 0, 0, 0, "doorbell in flight, first");
  check_retirement(env, index++, kOk, tag_b, 0, 0, 0, "doorbell in flight, second");
  env.set_fetch_latency(6);

  // clearing ENABLE stops the next fetch
  env.write(kCtrl, 0);
  uint32_t tag_c = next_tag(env);
  env.submit(legal_descriptor(env.rng(), tag_c), JobPlan());
  env.doorbell();
  fetches = env.fetch_requests();
  env.run(300);
  report.check_eq(env.fetch_requests(), fetches, "fetches while disabled");
  env.check_reg(kStatus, kStatSweepDone, "STATUS while disabled");
  env.write(kCtrl, kCtrlEnable);
  env.wait_retirements(index + 1, 20000);
  check_retirement(env, index++, kOk, tag_c, 0, 0, 0, "job after enable");
  check_last(env, kOk, 0, 0, 0, tag_c, "LAST_STATUS");

  // coalescing by count
  env.write(kCoalCount, 3);
  env.write(kIrqStatus, kIrqDone | kIrqFault);
  for (int j = 0; j < 2; ++j) run_one(env, legal_descriptor(env.rng(), next_tag(env)), JobPlan());
  index += 2;
  env.run(50);
  report.check(!env.dut()->irq_done, "irq_done before the third completion");
  run_one(env, legal_descriptor(env.rng(), next_tag(env)), JobPlan());
  env.run(3);
  report.check(env.dut()->irq_done, "irq_done after the third completion");
  report.check_eq(env.last_irq_done_rise(), env.retirements()[index].cycle + 1,
                  "cycle of the coalesced interrupt");
  ++index;
  env.write(kIrqStatus, kIrqDone);
  report.check(!env.dut()->irq_done, "irq_done after the clear");

  // coalescing by time-out
  const unsigned timeout = 40;
  env.write(kCoalCount, 100);
  env.write(kCoalTimeout, timeout);
  run_one(env, legal_descriptor(env.rng(), next_tag(env)), JobPlan());
  uint64_t retired_at = env.retirements()[index++].cycle;
  env.until([&] { return env.dut()->irq_done != 0; }, 500, "coalescing time-out");
  env.run(1);
  report.check_eq(env.last_irq_done_rise(), retired_at + timeout + 1, "time-out interrupt cycle");
  env.write(kIrqStatus, kIrqDone);
  env.write(kCoalTimeout, 0);
  env.write(kCoalCount, 0);
  run_one(env, legal_descriptor(env.rng(), next_tag(env)), JobPlan());
  ++index;
  env.run(3);
  report.check(env.dut()->irq_done, "COAL_COUNT 0 acts as 1");

  // counters
  env.set_counters(false);
  env.run(10);
  env.check_reg(kJobsDone, static_cast<uint32_t>(index), "JOBS_DONE");
  env.check_reg(kSatTotal, static_cast<uint32_t>(env.sat_total()), "SAT_TOTAL");
  env.check_reg(kEccCorr, static_cast<uint32_t>(env.ecc_total()), "ECC_CORR");
  env.check_reg(kEccAddr, env.ecc_last_addr(), "ECC_ADDR");
  env.check_reg(kArrayBusy, static_cast<uint32_t>(env.busy_total()), "ARRAY_BUSY");
  env.check_reg(kGemmCycles, static_cast<uint32_t>(env.gemm_total()), "GEMM_CYCLES");
  env.check_reg(kJobCycles, static_cast<uint32_t>(env.job_cycles_total()), "JOB_CYCLES");
  env.check_reg(kFaultCount, 0, "FAULT_COUNT");
}

// descriptor validation
void test_desc(Env& env) {
  smn::Report& report = env.report();
  bring_up(env, 4);
  env.set_counters(false);

  using Mutation = std::function<void(Descriptor&)>;
  auto set_shape = [](Descriptor& desc, unsigned seq, unsigned heads) {
    desc.word[5] = seq | (heads << 16);
  };
  auto set_width = [](Descriptor& desc, unsigned hidden, unsigned ffn) {
    desc.word[6] = hidden | (ffn << 16);
  };
  const uint64_t odd_mask = 0x2000001000ull;
  struct Case {
    const char* name;
    Mutation mutate;
  };
  const Case bad[] = {
      {"program address unaligned", [](Descriptor& d) { d.word[1] |= 0x20; }},
      {"PROG_HI reserved", [](Descriptor& d) { d.word[2] |= 0x100; }},
      {"program length zero", [](Descriptor& d) { d.word[2] &= 0xffff; }},
      {"mask address unaligned",
       [&](Descriptor& d) {
         d.word[3] = static_cast<uint32_t>(odd_mask | 0x10);
         d.word[4] = static_cast<uint32_t>(odd_mask >> 32);
       }},
      {"MASK_HI reserved",
       [&](Descriptor& d) {
         d.word[3] = static_cast<uint32_t>(odd_mask);
         d.word[4] = static_cast<uint32_t>(odd_mask >> 32) | 0x100;
       }},
      {"sequence 7", [&](Descriptor& d) { set_shape(d, 7, 1); }},
      {"sequence 513", [&](Descriptor& d) { set_shape(d, 513, 1); }},
      {"sequence 0", [&](Descriptor& d) { set_shape(d, 0, 1); }},
      {"SHAPE bits 15:10", [](Descriptor& d) { d.word[5] |= 1u << 12; }},
      {"heads 0", [&](Descriptor& d) { set_shape(d, 64, 0); }},
      {"heads 17", [&](Descriptor& d) { set_shape(d, 64, 17); }},
      {"SHAPE bits 31:21", [](Descriptor& d) { d.word[5] |= 1u << 25; }},
      {"hidden 96", [&](Descriptor& d) { set_width(d, 96, 256); }},
      {"hidden 0", [&](Descriptor& d) { set_width(d, 0, 256); }},
      {"hidden 1088", [&](Descriptor& d) { set_width(d, 1088, 256); }},
      {"WIDTH bits 15:11", [](Descriptor& d) { d.word[6] |= 1u << 13; }},
      {"feed-forward 48", [&](Descriptor& d) { set_width(d, 256, 48); }},
      {"feed-forward 0", [&](Descriptor& d) { set_width(d, 256, 0); }},
      {"feed-forward 4128", [&](Descriptor& d) { set_width(d, 256, 4128); }},
      {"WIDTH bits 31:29", [](Descriptor& d) { d.word[6] |= 1u << 30; }},
      {"FLAGS", [](Descriptor& d) { d.word[7] = 1u << 17; }},
      {"5 heads of 192", [&](Descriptor& d) {
         set_shape(d, 64, 5);
         set_width(d, 192, 256);
       }},
      {"3 heads of 64", [&](Descriptor& d) {
         set_shape(d, 64, 3);
         set_width(d, 64, 256);
       }},
      {"9 heads of 384", [&](Descriptor& d) {
         set_shape(d, 64, 9);
         set_width(d, 384, 256);
       }},
  };

  size_t index = 0;
  size_t starts = env.job_starts();
  for (const Case& test : bad) {
    uint32_t tag = next_tag(env);
    Descriptor desc = legal_descriptor(env.rng(), tag);
    set_shape(desc, 64, 4);
    set_width(desc, 256, 1024);
    test.mutate(desc);
    unsigned slot = run_one(env, desc, JobPlan());
    uint64_t slot_addr = env.slot_addr(slot);
    check_retirement(env, index++, kRejected, tag, 0, kBadDesc, kUnitCmdq, test.name);
    env.check_record(slot, kRejected, 0, tag, kBadDesc, kUnitCmdq, slot_addr, test.name);
    env.expect_log({kUnitCmdq, 3, false, kBadDesc, 1, slot_addr, tag});
  }
  report.check_eq(env.job_starts(), starts, "job starts of malformed descriptors");
  env.check_log("malformed descriptors");

  // masks with no valid token below the sequence length
  struct MaskCase {
    const char* name;
    unsigned seq;
    int token;  // the only set token, or -1 for none
  };
  const MaskCase empty[] = {
      {"mask all zero", 64, -1},
      {"token at the sequence length", 100, 100},
      {"token past the sequence length", 8, 300},
      {"token 511 of 511", 511, 511},
  };
  for (const MaskCase& test : empty) {
    uint32_t tag = next_tag(env);
    Descriptor desc = legal_descriptor(env.rng(), tag);
    set_shape(desc, test.seq, 1);
    desc.mask.fill(0);
    if (test.token >= 0) desc.mask[test.token / 8] = static_cast<uint8_t>(1u << (test.token % 8));
    unsigned slot = env.tail();
    uint64_t mask_addr = 0x7f00000000ull + 64ull * slot;
    run_one(env, desc, JobPlan());
    check_retirement(env, index++, kRejected, tag, 0, kMaskEmpty, kUnitCmdq, test.name);
    env.check_record(slot, kRejected, 0, tag, kMaskEmpty, kUnitCmdq, mask_addr, test.name);
    env.expect_log({kUnitCmdq, 3, false, kMaskEmpty, 1, mask_addr, tag});
  }
  report.check_eq(env.job_starts(), starts, "job starts of empty masks");

  // legal edge cases
  struct Edge {
    const char* name;
    unsigned seq;
    unsigned heads;
    unsigned hidden;
    unsigned ffn;
    unsigned token;
  };
  const Edge legal[] = {
      {"sequence 8", 8, 1, 64, 32, 7},        {"sequence 512", 512, 16, 1024, 4096, 511},
      {"15 heads of 960", 64, 15, 960, 256, 63}, {"token 64 of 65", 65, 3, 192, 512, 64},
      {"7 heads of 448", 300, 7, 448, 4064, 0},
  };
  for (const Edge& test : legal) {
    uint32_t tag = next_tag(env);
    Descriptor desc = legal_descriptor(env.rng(), tag);
    set_shape(desc, test.seq, test.heads);
    set_width(desc, test.hidden, test.ffn);
    desc.mask.fill(0);
    desc.mask[test.token / 8] = static_cast<uint8_t>(1u << (test.token % 8));
    unsigned slot = run_one(env, desc, JobPlan());
    check_retirement(env, index++, kOk, tag, 0, 0, 0, test.name);
    env.check_record(slot, kOk, 0, tag, 0, 0, 0, test.name);
  }
  report.check_eq(env.job_starts(), starts + sizeof legal / sizeof legal[0], "legal job starts");
  env.check_log("descriptor checks");
}

Fault fault(unsigned attempt, unsigned after, unsigned source, uint8_t code, uint8_t unit,
            uint64_t addr) {
  return Fault{attempt, after, source, code, unit, addr};
}

// classification, retry, retirement and engine reset
void test_errors(Env& env) {
  smn::Report& report = env.report();
  bring_up(env, 8);
  size_t index = 0;
  auto job = [&](const JobPlan& plan, uint32_t& tag) {
    tag = next_tag(env);
    return run_one(env, legal_descriptor(env.rng(), tag), plan);
  };
  uint32_t tag;

  // class 1 is logged and the job completes
  {
    JobPlan plan;
    plan.faults.push_back(fault(1, 5, 3, kScrubDouble, kUnitScrubber, 0x100040));
    unsigned slot = job(plan, tag);
    check_retirement(env, index++, kOk, tag, 0, kScrubDouble, kUnitScrubber, "class 1");
    env.check_record(slot, kOk, 0, tag, kScrubDouble, kUnitScrubber, 0x100040, "class 1");
  }

  // class 0 is neither logged nor acted on
  {
    JobPlan plan;
    plan.faults.push_back(fault(1, 3, 3, kEccSingle, kUnitSpad, 0x40));
    unsigned slot = job(plan, tag);
    check_retirement(env, index++, kOk, tag, 0, 0, 0, "class 0");
    env.check_record(slot, kOk, 0, tag, 0, 0, 0, "class 0");
  }

  // class 2 retries and then succeeds
  {
    uint64_t restarts = env.restarts();
    JobPlan plan;
    plan.faults.push_back(fault(1, 4, 3, kEccDouble, kUnitSpad, 0x41238));
    unsigned slot = job(plan, tag);
    check_retirement(env, index++, kOk, tag, 1, kEccDouble, kUnitSpad, "class 2 retried");
    env.check_record(slot, kOk, 1, tag, kEccDouble, kUnitSpad, 0x41238, "class 2 retried");
    report.check_eq(env.restarts() - restarts, 1, "restarts of one class 2 fault");
  }

  // class 2 past the retry limit
  {
    JobPlan plan;
    for (unsigned a = 1; a <= 3; ++a) {
      plan.faults.push_back(fault(a, 2 + a, 2, kCrcMismatch, kUnitDma, 0x9000000 + a));
    }
    unsigned slot = job(plan, tag);
    check_retirement(env, index++, kFailed, tag, 2, kCrcMismatch, kUnitDma, "class 2 failed");
    env.check_record(slot, kFailed, 2, tag, kCrcMismatch, kUnitDma, 0x9000001, "class 2 failed");
    env.write(kRetryLimit, 0);
    JobPlan once;
    once.faults.push_back(fault(1, 2, 4, kPsumParity, kUnitAccum, 0x1234));
    slot = job(once, tag);
    check_retirement(env, index++, kFailed, tag, 0, kPsumParity, kUnitAccum, "retry limit 0");
    env.check_record(slot, kFailed, 0, tag, kPsumParity, kUnitAccum, 0x1234, "retry limit 0");
    env.write(kRetryLimit, 2);
  }

  // class 3 from the command processor
  {
    JobPlan plan;
    plan.faults.push_back(fault(1, 6, 1, kBadInstr, kUnitCmdproc, 0x5500040));
    unsigned slot = job(plan, tag);
    check_retirement(env, index++, kRejected, tag, 0, kBadInstr, kUnitCmdproc, "class 3");
    env.check_record(slot, kRejected, 0, tag, kBadInstr, kUnitCmdproc, 0x5500040, "class 3");
  }

  // a second fault during the drain is secondary
  {
    JobPlan plan;
    plan.faults.push_back(fault(1, 3, 2, kRdSlverr, kUnitDma, 0x777000));
    plan.faults.push_back(fault(1, 4, 3, kEccDouble, kUnitSpad, 0x40040));
    unsigned slot = job(plan, tag);
    check_retirement(env, index++, kOk, tag, 1, kRdSlverr, kUnitDma, "secondary");
    env.check_record(slot, kOk, 1, tag, kRdSlverr, kUnitDma, 0x777000, "secondary");
  }

  // events of one cycle are logged in source order
  {
    JobPlan plan;
    plan.faults.push_back(fault(1, 5, 4, kPsumParity, kUnitAccum, 0x2001));
    plan.faults.push_back(fault(1, 5, 2, kRdSlverr, kUnitDma, 0x888000));
    plan.faults.push_back(fault(1, 5, 3, kScrubDouble, kUnitScrubber, 0x100100));
    plan.faults.push_back(fault(1, 5, 6, kCrcMismatch, kUnitDma, 0x999000));
    unsigned slot = job(plan, tag);
    check_retirement(env, index++, kOk, tag, 1, kRdSlverr, kUnitDma, "same cycle");
    env.check_record(slot, kOk, 1, tag, kRdSlverr, kUnitDma, 0x888000, "same cycle");
  }
  env.check_log("job faults");

  // software abort
  {
    JobPlan plan;
    plan.run_cycles = 400;
    plan.abort_in_run = true;
    plan.abort_after = 10;
    unsigned slot = job(plan, tag);
    check_retirement(env, index++, kAborted, tag, 0, 0, 0, "abort");
    env.check_record(slot, kAborted, 0, tag, 0, 0, 0, "abort");
    env.write(kCtrl, kCtrlEnable | kCtrlAbort);
    env.run(20);
    report.check_eq(env.retirements().size(), index, "abort with no job");
  }

  // an abort during the descriptor fetch ends the fetch, and the job never starts
  {
    env.set_fetch_latency(60);
    uint32_t expected_tag = next_tag(env);
    unsigned slot = env.tail();
    uint64_t starts = env.job_starts();
    JobPlan plan;
    plan.run_cycles = 400;
    env.submit(legal_descriptor(env.rng(), expected_tag), plan);
    env.doorbell();
    env.until([&] { return env.dut()->job_active != 0; }, 1000, "fetch start");
    env.write(kCtrl, kCtrlEnable | kCtrlAbort);
    env.wait_retirements(index + 1, 5000);
    check_retirement(env, index++, kAborted, expected_tag, 0, 0, 0, "abort during the fetch");
    env.check_record(slot, kAborted, 0, expected_tag, 0, 0, 0, "abort during the fetch");
    report.check_eq(env.job_starts() - starts, 0, "job starts of a job aborted in its fetch");
    env.set_fetch_latency(6);
  }

  // a fault with no job active is secondary and starts nothing
  {
    env.inject_logged(4, kPsumParity, kUnitAccum, 0x3003,
                      {kUnitAccum, 2, true, kPsumParity, 0, 0x3003, 0});
    env.run(30);
    report.check_eq(env.retirements().size(), index, "retirements after a fault with no job");
    env.check_reg(kStatus, kStatSweepDone, "STATUS after a fault with no job");
  }

  // watchdog
  {
    env.write(kWatchdog, 30);
    env.write(kRetryLimit, 1);
    JobPlan plan;
    plan.run_cycles = 300;
    uint32_t expected_tag = next_tag(env);
    unsigned slot = env.tail();
    env.submit(legal_descriptor(env.rng(), expected_tag), plan);
    env.expect_log({kUnitErrmgr, 2, false, kWatchdogCode, 1, 0, expected_tag});
    env.expect_log({kUnitErrmgr, 2, false, kWatchdogCode, 2, 0, expected_tag});
    env.doorbell();
    env.wait_retirements(index + 1, 20000);
    check_retirement(env, index++, kFailed, expected_tag, 1, kWatchdogCode, kUnitErrmgr,
                     "watchdog");
    env.check_record(slot, kFailed, 1, expected_tag, kWatchdogCode, kUnitErrmgr, 0, "watchdog");
    env.write(kWatchdog, 0);
    env.write(kRetryLimit, 2);
  }

  // read errors on the descriptor and on the mask are retried
  {
    env.fetch_errors().push_back(1);
    unsigned slot = job(JobPlan(), tag);
    check_retirement(env, index++, kOk, tag, 1, kRdSlverr, kUnitDma, "descriptor read error");
    env.check_record(slot, kOk, 1, tag, kRdSlverr, kUnitDma, env.slot_addr(slot),
                     "descriptor read error");
    env.fetch_errors().push_back(0);
    env.fetch_errors().push_back(2);
    uint64_t mask_addr = 0x7f00000000ull + 64ull * env.tail();
    slot = job(JobPlan(), tag);
    check_retirement(env, index++, kOk, tag, 1, kRdSlverr, kUnitDma, "mask read error");
    env.check_record(slot, kOk, 1, tag, kRdSlverr, kUnitDma, mask_addr, "mask read error");
  }
  env.check_log("abort, watchdog and fetch errors");

  // class 4 halts until an engine reset
  {
    JobPlan plan;
    plan.faults.push_back(fault(1, 7, 2, kAxiTimeoutCode, kUnitDma, 0x1230000));
    unsigned slot = job(plan, tag);
    check_retirement(env, index++, kEngineFault, tag, 0, kAxiTimeoutCode, kUnitDma, "class 4");
    report.check(!env.record_written(slot), "class 4 wrote a record");
    check_last(env, kEngineFault, 0, kAxiTimeoutCode, kUnitDma, tag, "class 4");
    env.check_reg(kStatus, kStatSweepDone | kStatHalted, "STATUS after class 4");
    env.check_reg(kRingHead, env.tail(), "RING_HEAD after class 4");
    uint32_t held_tag = next_tag(env);
    unsigned held_slot = env.tail();
    env.submit(legal_descriptor(env.rng(), held_tag), JobPlan());
    env.doorbell();
    uint64_t fetches = env.fetch_requests();
    env.run(300);
    report.check_eq(env.fetch_requests(), fetches, "fetches while halted");
    env.write(kCtrl, kCtrlEnable | kCtrlEngineReset);
    env.wait_retirements(index + 1, 20000);
    check_retirement(env, index++, kOk, held_tag, 0, 0, 0, "job after the engine reset");
    env.check_record(held_slot, kOk, 0, held_tag, 0, 0, 0, "job after the engine reset");
    env.check_reg(kStatus, kStatSweepDone, "STATUS after the engine reset");
  }

  // a record write error is an engine fault, and the head still advances
  {
    env.record_errors().push_back(true);
    unsigned slot = job(JobPlan(), tag);
    check_retirement(env, index++, kEngineFault, tag, 0, 0, 0, "record error");
    env.expect_log({kUnitCmdq, 4, true, kRecordErr, 1, env.slot_addr(slot) + 32, tag});
    env.check_reg(kRingHead, env.tail(), "RING_HEAD after a record error");
    env.check_reg(kStatus, kStatSweepDone | kStatHalted, "STATUS after a record error");
    env.write(kCtrl, kCtrlEnable | kCtrlEngineReset);
    env.until([&] { return env.read(kStatus) == kStatSweepDone; }, 2000, "engine reset");
  }

  // engine reset of a running job keeps the ring
  {
    JobPlan plan;
    plan.run_cycles = 2000;
    uint32_t expected_tag = next_tag(env);
    env.submit(legal_descriptor(env.rng(), expected_tag), plan);
    uint32_t next = next_tag(env);
    unsigned next_slot = env.tail();
    env.submit(legal_descriptor(env.rng(), next), JobPlan());
    env.doorbell();
    env.until([&] { return env.cp_running(); }, 2000, "long job start");
    env.run(20);
    env.write(kCtrl, kCtrlEnable | kCtrlEngineReset);
    env.wait_retirements(index + 1, 5000);
    check_retirement(env, index++, kEngineReset, expected_tag, 0, 0, 0, "engine reset");
    uint32_t status = env.read(kStatus);
    report.check((status & kStatResetting) != 0, "RESETTING during the engine reset (0x%x)",
                 status);
    env.wait_retirements(index + 1, 20000);
    check_retirement(env, index++, kOk, next, 0, 0, 0, "job after an engine reset");
    env.check_record(next_slot, kOk, 0, next, 0, 0, 0, "job after an engine reset");
    env.check_reg(kRingHead, env.tail(), "RING_HEAD kept through the engine reset");
  }

  // an engine fault during an engine reset is a reset fault and halts again
  {
    env.write(kCtrl, kCtrlEnable | kCtrlEngineReset);
    env.run(10);
    env.inject_logged(2, kAxiTimeoutCode, kUnitDma, 0x4440000,
                      {kUnitDma, 4, true, kResetFault, 0, 0x4440000, 0});
    env.until([&] { return (env.read(kStatus) & kStatResetting) == 0; }, 2000, "reset end");
    env.check_reg(kStatus, kStatSweepDone | kStatHalted, "STATUS after a reset fault");
    env.write(kCtrl, kCtrlEnable | kCtrlEngineReset);
    env.until([&] { return env.read(kStatus) == kStatSweepDone; }, 2000, "engine reset");
    run_one(env, legal_descriptor(env.rng(), tag = next_tag(env)), JobPlan());
    check_retirement(env, index++, kOk, tag, 0, 0, 0, "job after a reset fault");
  }
  env.check_log("engine faults");
  env.check_reg(kJobsDone, static_cast<uint32_t>(index), "JOBS_DONE");
  report.check_eq(env.engine_resets(), 5, "engine reset pulses");
}

// resets in the middle of traffic
void test_reset(Env& env) {
  smn::Report& report = env.report();
  bring_up(env, 8);
  for (int round = 0; round < 3; ++round) {
    // full reset during a job and register traffic
    for (int j = 0; j < 5; ++j) {
      JobPlan plan;
      plan.run_cycles = 30 + env.rng().below(100);
      env.submit(legal_descriptor(env.rng(), next_tag(env)), plan);
    }
    env.doorbell();
    env.run(60 + env.rng().below(200));
    env.read_nowait(kJobCycles);
    env.write_nowait(kWatchdog, 0x77);
    env.run(1);
    env.set_backpressure(0);
    env.reset(2 + env.rng().below(4));
    env.retirements().clear();
    uint64_t first = env.now();
    env.read_nowait(kRingHead);
    env.write_nowait(kRetryLimit, 5);
    env.cycle();
    report.check(env.last_ar_accept() == first && env.last_aw_accept() == first,
                 "access in the first cycle after a reset in traffic");
    env.until([&] { return !env.port_busy(); }, 100, "first accesses");
    report.check(!env.read_results().empty() && env.read_results().back() == 0,
                 "RING_HEAD after reset");
    env.read_results().clear();
    env.check_reg(kRetryLimit, 5, "RETRY_LIMIT written in the first cycle");
    env.check_reg(kJobsDone, 0, "JOBS_DONE after reset");
    env.check_reg(kWatchdog, 0, "WATCHDOG after reset");
    env.set_backpressure(30);
    wait_sweep(env);
    env.setup_ring(0x200000000ull + 0x1000 * round, 8);
    env.write(kCtrl, kCtrlEnable);
    uint32_t tag = next_tag(env);
    unsigned slot = run_one(env, legal_descriptor(env.rng(), tag), JobPlan());
    check_retirement(env, 0, kOk, tag, 0, 0, 0, "job after a reset in traffic");
    env.check_record(slot, kOk, 0, tag, 0, 0, 0, "job after a reset in traffic");
    env.retirements().clear();
  }

  // engine resets at random points of a stream of jobs
  size_t submitted = 0;
  for (int round = 0; round < 6; ++round) {
    for (int j = 0; j < 3; ++j) {
      JobPlan plan;
      plan.run_cycles = 10 + env.rng().below(80);
      env.submit(legal_descriptor(env.rng(), next_tag(env)), plan);
      ++submitted;
    }
    env.doorbell();
    env.run(env.rng().below(150));
    env.write(kCtrl, kCtrlEnable | kCtrlEngineReset);
    env.wait_retirements(submitted, 50000);
  }
  env.run(100);
  report.check_eq(env.retirements().size(), submitted, "every job retired once");
  for (const Retirement& retired : env.retirements()) {
    report.check(retired.status == kOk || retired.status == kEngineReset,
                 "status %u during engine resets", retired.status);
  }
  env.check_reg(kRingHead, env.tail(), "RING_HEAD after engine resets");
  env.check_reg(kFaultCount, 0, "FAULT_COUNT after engine resets");
}

// an engine reset waits for the DMA and the scratchpad, and the events of
// the aborted attempt that arrive meanwhile are logged as they came,
// secondary, and never halt the engine
void test_reset_wait(Env& env) {
  smn::Report& report = env.report();
  bring_up(env, 8);
  uint32_t tag = next_tag(env);
  run_one(env, legal_descriptor(env.rng(), tag), JobPlan());
  check_retirement(env, 0, kOk, tag, 0, 0, 0, "job before the engine reset");

  env.set_dma_busy(200);
  env.set_spad_busy(100);
  env.write(kCtrl, kCtrlEnable | kCtrlEngineReset);
  env.run(20);
  env.inject_logged(3, kEccDouble, kUnitSpad, 0x12340, {kUnitSpad, 2, true, kEccDouble, 0, 0x12340, 0});
  env.run(5);
  env.inject_logged(2, kAxiTimeoutCode, kUnitDma, 0x5550000,
                    {kUnitDma, 4, true, kAxiTimeoutCode, 0, 0x5550000, 0});
  env.run(20);
  env.check_reg(kStatus, kStatSweepDone | kStatResetting, "STATUS with events in the wait");
  env.until([&] { return env.dut()->dma_idle != 0; }, 400, "DMA idle");
  env.run(100);
  report.check_eq(env.engine_resets(), 0, "engine resets while the scratchpad is busy");
  env.check_reg(kStatus, kStatSweepDone | kStatResetting, "STATUS while the scratchpad is busy");

  env.set_spad_busy(0);
  env.until([&] { return (env.read(kStatus) & kStatResetting) == 0; }, 2000, "reset end");
  report.check_eq(env.engine_resets(), 1, "engine resets after the wait");
  env.check_reg(kStatus, kStatSweepDone, "STATUS after the engine reset");
  env.check_log("events during the reset wait");

  tag = next_tag(env);
  run_one(env, legal_descriptor(env.rng(), tag), JobPlan());
  check_retirement(env, 1, kOk, tag, 0, 0, 0, "job after the engine reset");
}

// an engine reset retires only a job whose descriptor fetch started before
// the request, a job that the same write enables waits for the sweep and
// runs, and the events taken from the request until the units are reset are
// secondary
void test_reset_fetch(Env& env) {
  smn::Report& report = env.report();
  bring_up(env, 8);
  env.set_backpressure(0);
  size_t index = 0;
  uint32_t tag = next_tag(env);
  run_one(env, legal_descriptor(env.rng(), tag), JobPlan());
  check_retirement(env, index++, kOk, tag, 0, 0, 0, "job before the engine resets");

  // writes the request and presents the events, one a cycle, from the cycle
  // in which the write takes effect
  struct Planted {
    unsigned source;
    uint8_t code;
    uint8_t unit;
    uint64_t addr;
    LogEntry entry;
  };
  auto request_with_events = [&](const std::vector<Planted>& events) {
    uint64_t accepted = env.last_aw_accept();
    env.write_nowait(kCtrl, kCtrlEnable | kCtrlEngineReset);
    env.until([&] { return env.last_aw_accept() != accepted; }, 20, "CTRL write");
    uint64_t effect = env.now();
    for (const Planted& event : events) {
      env.inject_logged(event.source, event.code, event.unit, event.addr, event.entry);
      env.cycle();
    }
    report.check(env.last_reset_request() == effect,
                 "engine reset request at cycle %" PRIu64 ", expected %" PRIu64,
                 env.last_reset_request(), effect);
  };

  // ENABLE and ENGINE_RESET in one write with a job waiting in the ring
  {
    env.write(kCtrl, 0);
    env.set_fetch_latency(30);
    env.set_spad_busy(100);
    tag = next_tag(env);
    unsigned slot = env.tail();
    uint64_t mask_addr = 0x7f00000000ull + 64ull * slot;
    env.submit(legal_descriptor(env.rng(), tag), JobPlan());
    uint64_t fetches = env.fetch_requests();
    env.doorbell();
    env.run(20);
    uint64_t resets = env.engine_resets();
    size_t retired = env.retirements().size();
    report.check_eq(env.fetch_requests(), fetches, "fetches while the ring is disabled");
    env.fetch_addresses().clear();

    request_with_events(
        {{3, kEccDouble, kUnitSpad, 0x52340, {kUnitSpad, 2, true, kEccDouble, 0, 0x52340, 0}},
         {5, kPsumParity, kUnitAccum, 0x1234, {kUnitAccum, 2, true, kPsumParity, 0, 0x1234, 0}}});
    env.run(20);
    env.inject_logged(2, kAxiTimeoutCode, kUnitDma, 0x6660000,
                      {kUnitDma, 4, true, kAxiTimeoutCode, 0, 0x6660000, 0});
    env.run(60);
    env.check_reg(kStatus, kStatSweepDone | kStatResetting, "STATUS while the engine reset waits");
    report.check_eq(env.fetch_addresses().size(), 0, "fetches while the engine reset waits");
    report.check_eq(env.retirements().size(), retired, "retirements while the engine reset waits");
    report.check_eq(env.engine_resets(), resets, "engine resets while the scratchpad is busy");

    env.set_spad_busy(0);
    env.until([&] { return (env.read(kStatus) & kStatResetting) == 0; }, 2000, "reset end");
    report.check_eq(env.engine_resets(), resets + 1, "engine resets after the wait");
    env.wait_retirements(index + 1, 20000);
    check_retirement(env, index++, kOk, tag, 0, 0, 0, "job enabled with the engine reset");
    env.check_record(slot, kOk, 0, tag, 0, 0, 0, "job enabled with the engine reset");
    check_last(env, kOk, 0, 0, 0, tag, "job enabled with the engine reset");
    std::vector<uint64_t> want = {env.slot_addr(slot), mask_addr};
    report.check(env.fetch_addresses() == want,
                 "fetches of the job enabled with the engine reset: %zu, expected 2",
                 env.fetch_addresses().size());
    env.check_reg(kStatus, kStatSweepDone, "STATUS after the engine reset");
    env.check_log("job enabled with the engine reset");
  }

  // a descriptor fetch in flight at the request retires its job with
  // ENGINE_RESET, and an event taken in the cycle of the request is secondary
  {
    env.write(kCtrl, 0);
    env.set_spad_busy(100);
    tag = next_tag(env);
    unsigned slot = env.tail();
    env.submit(legal_descriptor(env.rng(), tag), JobPlan());
    uint32_t next = next_tag(env);
    unsigned next_slot = env.tail();
    env.submit(legal_descriptor(env.rng(), next), JobPlan());
    env.doorbell();
    uint64_t fetches = env.fetch_requests();
    env.write_nowait(kCtrl, kCtrlEnable);
    env.until([&] { return env.fetch_requests() == fetches + 1; }, 50, "descriptor request");
    request_with_events(
        {{4, kCrcMismatch, kUnitDma, 0x7770000, {kUnitDma, 2, true, kCrcMismatch, 1, 0x7770000, 0}}});
    env.run(60);
    env.check_reg(kStatus, kStatSweepDone | kStatBusy | kStatResetting,
                  "STATUS while the fetched job drains");
    env.set_spad_busy(0);
    env.wait_retirements(index + 2, 20000);
    check_retirement(env, index++, kEngineReset, tag, 0, 0, 0, "job fetched before the request");
    report.check(!env.record_written(slot), "record of the job fetched before the request");
    check_retirement(env, index++, kOk, next, 0, 0, 0, "job after the fetched one");
    env.check_record(next_slot, kOk, 0, next, 0, 0, 0, "job after the fetched one");
    env.check_reg(kRingHead, env.tail(), "RING_HEAD after the engine resets");
    env.check_reg(kJobsDone, static_cast<uint32_t>(index), "JOBS_DONE after the engine resets");
    env.check_log("job fetched before the request");
  }
  env.set_fetch_latency(6);
}

// random jobs with random faults against the expected outcome
void test_random(Env& env) {
  smn::Report& report = env.report();
  unsigned size = 3 + env.rng().below(14);
  bring_up(env, size);
  unsigned limit = env.rng().below(4);
  env.write(kRetryLimit, limit);
  env.set_drain_cycles(5 + env.rng().below(30));

  struct Expect {
    unsigned slot;
    uint32_t tag;
    uint8_t status;
    uint8_t retries;
    uint8_t code;
    uint8_t unit;
    uint64_t addr;
  };
  size_t index = 0;
  for (int batch = 0; batch < 12; ++batch) {
    env.set_backpressure(env.rng().below(60));
    unsigned count = 1 + env.rng().below(size - 1);
    std::vector<Expect> expects;
    for (unsigned j = 0; j < count; ++j) {
      uint32_t tag = next_tag(env);
      JobPlan plan;
      plan.run_cycles = 8 + env.rng().below(80);
      Expect expect{env.tail(), tag, kOk, 0, 0, 0, 0};
      unsigned kind = env.rng().below(100);
      unsigned after = 1 + env.rng().below(plan.run_cycles - 2);
      uint64_t addr = env.rng().next() & 0xffffffffffull;
      if (kind < 15) {
        plan.faults.push_back(fault(1, after, 3, kScrubDouble, kUnitScrubber, addr));
        expect.code = kScrubDouble;
        expect.unit = kUnitScrubber;
        expect.addr = addr;
      } else if (kind < 40) {
        unsigned failing = 1 + env.rng().below(limit + 2);
        for (unsigned a = 1; a <= failing; ++a) {
          unsigned source = 1 + env.rng().below(kUnitSources);
          plan.faults.push_back(
              fault(a, 1 + env.rng().below(plan.run_cycles - 2), source, kEccDouble, kUnitSpad,
                    a == 1 ? addr : addr + a));
        }
        expect.code = kEccDouble;
        expect.unit = kUnitSpad;
        expect.addr = addr;
        if (failing <= limit) {
          expect.retries = static_cast<uint8_t>(failing);
        } else {
          expect.status = kFailed;
          expect.retries = static_cast<uint8_t>(limit);
        }
      } else if (kind < 48) {
        plan.faults.push_back(fault(1, after, 1, kBadInstr, kUnitCmdproc, addr));
        expect.status = kRejected;
        expect.code = kBadInstr;
        expect.unit = kUnitCmdproc;
        expect.addr = addr;
      } else if (kind < 55) {
        plan.run_cycles += 100;
        plan.abort_in_run = true;
        plan.abort_after = after;
        expect.status = kAborted;
      } else if (kind < 62) {
        plan.mask_errors = env.rng().chance(50) ? 1 : 3;
        expect.code = kRdSlverr;
        expect.unit = kUnitDma;
        expect.addr = 0x7f00000000ull + 64ull * env.tail();
        if (limit == 0) {
          expect.status = kFailed;
        } else {
          expect.retries = 1;
        }
      }
      env.submit(legal_descriptor(env.rng(), tag), plan);
      expects.push_back(expect);
    }
    env.doorbell();
    env.wait_retirements(index + count, 200000);
    for (const Expect& expect : expects) {
      check_retirement(env, index++, expect.status, expect.tag, expect.retries, expect.code,
                       expect.unit, "random job");
      env.check_record(expect.slot, expect.status, expect.retries, expect.tag, expect.code,
                       expect.unit, expect.addr, "random job");
    }
    if (!report.ok()) break;
  }
  env.check_log("random jobs");
  env.check_reg(kJobsDone, static_cast<uint32_t>(index), "JOBS_DONE");
  env.check_reg(kRingHead, env.tail(), "RING_HEAD");
}


// sources hold their events, the manager logs one per cycle and every fault
// is logged or counted
void test_events(Env& env) {
  smn::Report& report = env.report();
  bring_up(env, 8);
  env.set_counters(false);
  uint32_t logged = 0;

  // one source streaming is taken once per cycle, never refused
  {
    uint64_t refused = env.cycles_refused();
    uint64_t taken = env.events_taken();
    for (unsigned n = 0; n < 50; ++n) {
      env.inject(3, kScrubDouble, kUnitScrubber, 0x100000 + 8 * n);
    }
    uint64_t start = env.now();
    env.until([&] { return !env.events_held(); }, 200, "a stream of one source");
    report.check_eq(env.now() - start, 50, "cycles to take 50 events of one source");
    report.check_eq(env.events_taken() - taken, 50, "events taken of one source");
    report.check_eq(env.cycles_refused() - refused, 0, "cycles a lone source was refused");
    env.run(5);
    logged += 50;
    env.check_reg(kFaultCount, logged, "FAULT_COUNT after one source");
  }

  // six sources at once fill the queue, wait and are all logged in order
  {
    uint64_t refused = env.cycles_refused();
    for (unsigned n = 0; n < 30; ++n) {
      for (unsigned source = 1; source <= kUnitSources; ++source) {
        uint8_t code = (n + source) % 3 == 0 ? kPsumParity : kScrubDouble;
        uint8_t unit = code == kPsumParity ? kUnitAccum : kUnitScrubber;
        env.inject(source, code, unit, 0x200000ull * source + 8 * n);
      }
    }
    uint64_t start = env.now();
    env.until([&] { return !env.events_held(); }, 400, "six sources");
    env.run(60);
    uint64_t took = env.now() - start;
    logged += 180;
    report.check(env.cycles_refused() > refused, "the queue never filled under six sources");
    report.check_eq(env.busiest_take(), kUnitSources, "events taken in one cycle at most");
    report.check(env.longest_wait() <= kMaxWait, "longest wait %" PRIu64, env.longest_wait());
    report.check(took >= 180, "180 faults logged in %" PRIu64 " cycles", took);
    env.check_reg(kFaultCount, logged, "FAULT_COUNT after six sources");
    report.check_eq(env.faults_logged(), logged, "log pulses after six sources");
    env.check_log("six sources");
  }

  // corrected events are taken and never logged
  {
    for (unsigned n = 0; n < 20; ++n) env.inject(1 + n % kUnitSources, kEccSingle, kUnitSpad, 8 * n);
    env.until([&] { return !env.events_held(); }, 100, "corrected events");
    env.run(10);
    env.check_reg(kFaultCount, logged, "FAULT_COUNT after corrected events");
  }

  // full log: faults past 16 unacknowledged ones are counted as lost
  {
    env.check_reg(kFaultLost, logged - 16, "FAULT_LOST without an acknowledgement");
    env.write(kFaultAck, logged);
    uint32_t lost = logged - 16;
    for (unsigned n = 0; n < 16; ++n) env.inject(2, kScrubDouble, kUnitScrubber, 0x100400 + 8 * n);
    env.run(30);
    logged += 16;
    env.check_reg(kFaultLost, lost, "FAULT_LOST with 16 unacknowledged faults");
    env.inject(5, kScrubDouble, kUnitScrubber, 0x100500);
    env.run(10);
    logged += 1;
    env.check_reg(kFaultLost, lost + 1, "FAULT_LOST with 17 unacknowledged faults");
    env.write(kFaultAck, logged - 3);
    for (unsigned n = 0; n < 13; ++n) env.inject(6, kScrubDouble, kUnitScrubber, 0x100600 + 8 * n);
    env.run(30);
    logged += 13;
    env.check_reg(kFaultLost, lost + 1, "FAULT_LOST after acknowledging up to 3 faults ago");
    env.inject(1, kScrubDouble, kUnitScrubber, 0x100700);
    env.run(10);
    logged += 1;
    env.check_reg(kFaultLost, lost + 2, "FAULT_LOST once 16 are unacknowledged again");
    env.check_reg(kFaultCount, logged, "FAULT_COUNT with acknowledgements");
    env.check_log("acknowledged log");
  }

  // dropped events are counted apart and start nothing without a job
  {
    env.drop_events(3);
    env.run(1);
    env.drop_events(15);
    env.run(10);
    env.check_reg(kFaultDropped, 18, "FAULT_DROPPED");
    env.check_reg(kFaultCount, logged, "FAULT_COUNT after drops");
    env.check_reg(kStatus, kStatSweepDone, "STATUS after drops without a job");
    report.check_eq(env.retirements().size(), 0, "retirements after drops without a job");
  }

  // events held through a job and its drain are all logged
  {
    JobPlan plan;
    plan.run_cycles = 60;
    for (unsigned source = 1; source <= kUnitSources; ++source) {
      for (unsigned n = 0; n < 6; ++n) {
        plan.faults.push_back({1, 10, source, kScrubDouble, kUnitScrubber, 0x100800 + 64 * source + 8 * n});
      }
    }
    uint32_t tag = next_tag(env);
    unsigned slot = run_one(env, legal_descriptor(env.rng(), tag), plan);
    logged += 36;
    check_retirement(env, 0, kOk, tag, 0, kScrubDouble, kUnitScrubber, "job with held class 1 events");
    env.check_record(slot, kOk, 0, tag, kScrubDouble, kUnitScrubber, 0x100840, "job with held class 1 events");
    env.run(20);
    env.check_reg(kFaultCount, logged, "FAULT_COUNT after the job");
    env.check_reg(kFaultDropped, 18, "FAULT_DROPPED after the job");
    report.check_eq(env.faults_logged(), logged, "log pulses after the job");
    env.check_log("held events in a job");
  }
}

// drain end, error rewrite, descriptor read retries and aborts in the fetch
void test_drain(Env& env) {
  smn::Report& report = env.report();
  bring_up(env, 8);
  env.set_counters(false);
  size_t index = 0;
  uint32_t tag;
  auto job = [&](const JobPlan& plan, uint32_t& job_tag) {
    job_tag = next_tag(env);
    return run_one(env, legal_descriptor(env.rng(), job_tag), plan);
  };
  auto words = [](std::initializer_list<uint32_t> list) {
    std::vector<uint32_t> out;
    for (uint32_t addr : list) out.push_back(addr >> 3);
    return out;
  };

  // a drain waits for events still held after every unit went idle
  {
    env.set_drain_cycles(2);
    env.set_spad_busy(0);
    uint64_t held = env.held_while_idle();
    JobPlan plan;
    plan.run_cycles = 80;
    plan.faults.push_back({1, 5, 2, kRdSlverr, kUnitDma, 0x5550000});
    for (unsigned source = 1; source <= kUnitSources; ++source) {
      for (unsigned n = 0; n < 8; ++n) {
        plan.faults.push_back({1, 5, source, kScrubDouble, kUnitScrubber, 0x101000 + 64 * source + 8 * n});
      }
    }
    unsigned slot = job(plan, tag);
    check_retirement(env, index++, kOk, tag, 1, kScrubDouble, kUnitScrubber, "held events in a drain");
    env.check_record(slot, kOk, 1, tag, kScrubDouble, kUnitScrubber, 0x101040, "held events in a drain");
    report.check(env.held_while_idle() > held, "no drain met a held event with the units idle");
    env.check_log("held events in a drain");
    env.set_drain_cycles(12);
    env.set_spad_busy(20);
  }

  // an event raised during the drain is secondary, of the drained attempt,
  // and its word is rewritten before the retry
  {
    JobPlan plan;
    plan.run_cycles = 60;
    plan.faults.push_back({1, 6, 4, kEccDouble, kUnitSpad, 0x40100});
    tag = next_tag(env);
    unsigned slot = env.tail();
    size_t drains = env.rewrite_lists().size();
    env.submit(legal_descriptor(env.rng(), tag), plan);
    env.doorbell();
    env.until([&] { return env.dut()->engine_abort != 0; }, 5000, "drain start");
    env.inject_logged(5, kEccDouble, kUnitAccum, 0x48208,
                      {kUnitAccum, 2, true, kEccDouble, 1, 0x48208, tag});
    env.wait_retirements(index + 1, 20000);
    check_retirement(env, index++, kOk, tag, 1, kEccDouble, kUnitSpad, "event in a drain");
    env.check_record(slot, kOk, 1, tag, kEccDouble, kUnitSpad, 0x40100, "event in a drain");
    if (report.check(env.rewrite_lists().size() > drains, "no drain for the late event")) {
      report.check(env.rewrite_lists()[drains] == words({0x40100, 0x48208}),
                   "rewrite of the attempt and its late event");
    }
    env.check_log("event in a drain");
  }

  // the last event of a drain arrives in the cycle the scratchpad goes idle
  {
    env.set_drain_cycles(2);
    env.set_spad_busy(100);
    JobPlan plan;
    plan.run_cycles = 60;
    plan.faults.push_back({1, 5, 2, kCrcMismatch, kUnitDma, 0x6660000});
    tag = next_tag(env);
    unsigned slot = env.tail();
    env.submit(legal_descriptor(env.rng(), tag), plan);
    env.doorbell();
    env.until([&] { return env.dut()->engine_abort != 0; }, 5000, "drain start");
    env.run(60);
    report.check(env.dut()->engine_abort, "drain ended with the scratchpad busy");
    env.inject_logged(6, kScrubDouble, kUnitScrubber, 0x100ff8,
                      {kUnitScrubber, 1, true, kScrubDouble, 1, 0x100ff8, tag});
    env.set_spad_busy(0);
    env.wait_retirements(index + 1, 20000);
    check_retirement(env, index++, kOk, tag, 1, kCrcMismatch, kUnitDma, "event as the drain ends");
    env.check_record(slot, kOk, 1, tag, kCrcMismatch, kUnitDma, 0x6660000, "event as the drain ends");
    env.check_log("event as the drain ends");
    env.set_drain_cycles(12);
    env.set_spad_busy(20);
  }

  // a word reported twice is rewritten once, in the order reported
  {
    JobPlan plan;
    plan.faults.push_back({1, 4, 4, kEccDouble, kUnitSpad, 0x60018});
    plan.faults.push_back({1, 4, 5, kEccDouble, kUnitSpad, 0x7ffc0});
    plan.faults.push_back({1, 5, 3, kEccDouble, kUnitSpad, 0x6001c});
    size_t drains = env.rewrite_lists().size();
    unsigned slot = job(plan, tag);
    check_retirement(env, index++, kOk, tag, 1, kEccDouble, kUnitSpad, "repeated word");
    env.check_record(slot, kOk, 1, tag, kEccDouble, kUnitSpad, 0x60018, "repeated word");
    if (report.check(env.rewrite_lists().size() == drains + 1, "drains of the repeated word")) {
      report.check(env.rewrite_lists()[drains] == words({0x60018, 0x7ffc0}), "rewrite of a repeated word");
    }
  }

  // eight distinct words still retry, nine fail without a retry
  for (unsigned count : {8u, 9u}) {
    JobPlan plan;
    std::vector<uint32_t> addrs;
    for (unsigned n = 0; n < count; ++n) {
      uint32_t addr = 0x80000 + 0x1040 * n;
      unsigned source = 1 + n % kUnitSources;
      plan.faults.push_back({1, 4 + n / kUnitSources, source, kEccDouble, kUnitSpad, addr});
      if (n < kRewriteDepth) addrs.push_back(addr);
    }
    std::vector<uint32_t> expected;
    for (uint32_t addr : addrs) expected.push_back(addr >> 3);
    size_t drains = env.rewrite_lists().size();
    unsigned slot = job(plan, tag);
    uint8_t status = count <= kRewriteDepth ? kOk : kFailed;
    uint8_t retries = count <= kRewriteDepth ? 1 : 0;
    check_retirement(env, index++, status, tag, retries, kEccDouble, kUnitSpad, "distinct words");
    env.check_record(slot, status, retries, tag, kEccDouble, kUnitSpad, 0x80000, "distinct words");
    if (report.check(env.rewrite_lists().size() == drains + 1, "drains of %u words", count)) {
      report.check(env.rewrite_lists()[drains] == expected, "rewrite of %u distinct words", count);
    }
  }

  // a drain that retires still rewrites its words
  {
    env.write(kRetryLimit, 0);
    JobPlan plan;
    plan.faults.push_back({1, 3, 4, kEccDouble, kUnitSpad, 0x90008});
    size_t drains = env.rewrite_lists().size();
    unsigned slot = job(plan, tag);
    check_retirement(env, index++, kFailed, tag, 0, kEccDouble, kUnitSpad, "rewrite at retirement");
    env.check_record(slot, kFailed, 0, tag, kEccDouble, kUnitSpad, 0x90008, "rewrite at retirement");
    if (report.check(env.rewrite_lists().size() == drains + 1, "drains of the retired job")) {
      report.check(env.rewrite_lists()[drains] == words({0x90008}), "rewrite at retirement");
    }
    env.write(kRetryLimit, 2);
  }

  // a dropped event makes the rewrite incomplete, and alone it still fails the attempt
  {
    uint32_t dropped = env.read(kFaultDropped);
    JobPlan plan;
    plan.run_cycles = 200;
    plan.faults.push_back({1, 5, 4, kEccDouble, kUnitSpad, 0xa0010});
    tag = next_tag(env);
    unsigned slot = env.tail();
    env.submit(legal_descriptor(env.rng(), tag), plan);
    env.doorbell();
    env.until([&] { return env.cp_running(); }, 5000, "job start");
    env.run(5);
    env.drop_events(2);
    env.wait_retirements(index + 1, 20000);
    check_retirement(env, index++, kFailed, tag, 0, kEccDouble, kUnitSpad, "drop with an event");
    env.check_record(slot, kFailed, 0, tag, kEccDouble, kUnitSpad, 0xa0010, "drop with an event");

    JobPlan quiet;
    quiet.run_cycles = 200;
    tag = next_tag(env);
    slot = env.tail();
    env.submit(legal_descriptor(env.rng(), tag), quiet);
    env.doorbell();
    env.until([&] { return env.cp_running(); }, 5000, "job start");
    env.run(10);
    env.drop_events(1);
    env.wait_retirements(index + 1, 20000);
    check_retirement(env, index++, kFailed, tag, 0, 0, 0, "drop alone");
    env.check_record(slot, kFailed, 0, tag, 0, 0, 0, "drop alone");
    env.check_reg(kFaultDropped, dropped + 3, "FAULT_DROPPED after the drops");
    env.check_log("drops");
  }

  // a descriptor read error is retried from the same slot up to the limit
  {
    for (int n = 0; n < 3; ++n) env.fetch_errors().push_back(1);
    uint64_t starts = env.job_starts();
    env.fetch_addresses().clear();
    unsigned slot = env.tail();
    JobPlan plan;
    env.submit(legal_descriptor(env.rng(), next_tag(env)), plan);
    env.doorbell();
    env.wait_retirements(index + 1, 20000);
    uint64_t slot_addr = env.slot_addr(slot);
    check_retirement(env, index++, kFailed, 0, 2, kRdSlverr, kUnitDma, "descriptor errors");
    env.check_record(slot, kFailed, 2, 0, kRdSlverr, kUnitDma, slot_addr, "descriptor errors");
    report.check_eq(env.job_starts(), starts, "job starts with descriptor errors");
    report.check_eq(env.fetch_addresses().size(), 3, "descriptor fetches with errors");
    for (uint64_t addr : env.fetch_addresses()) {
      report.check_eq(addr, slot_addr, "descriptor fetch address of the retry");
    }
    env.check_reg(kRingHead, env.tail(), "RING_HEAD after descriptor errors");
    env.check_log("descriptor errors");

    // descriptor error, then mask error, then success
    env.fetch_errors().push_back(1);
    env.fetch_errors().push_back(0);
    env.fetch_errors().push_back(2);
    env.fetch_addresses().clear();
    uint64_t mask_addr = 0x7f00000000ull + 64ull * env.tail();
    slot = job(JobPlan(), tag);
    slot_addr = env.slot_addr(slot);
    check_retirement(env, index++, kOk, tag, 2, kRdSlverr, kUnitDma, "descriptor then mask error");
    env.check_record(slot, kOk, 2, tag, kRdSlverr, kUnitDma, slot_addr, "descriptor then mask error");
    std::vector<uint64_t> want = {slot_addr, slot_addr, mask_addr, slot_addr, mask_addr};
    report.check(env.fetch_addresses() == want, "fetches of descriptor then mask errors");
    report.check_eq(env.job_starts(), starts + 1, "job starts after descriptor then mask errors");
  }

  // an abort during the mask fetch ends the fetch and the job never starts
  {
    env.set_fetch_latency(50);
    uint64_t starts = env.job_starts();
    uint64_t fetches = env.fetch_requests();
    tag = next_tag(env);
    unsigned slot = env.tail();
    env.submit(legal_descriptor(env.rng(), tag), JobPlan());
    env.doorbell();
    env.until([&] { return env.fetch_requests() == fetches + 2; }, 2000, "mask request");
    env.write(kCtrl, kCtrlEnable | kCtrlAbort);
    env.wait_retirements(index + 1, 5000);
    check_retirement(env, index++, kAborted, tag, 0, 0, 0, "abort in the mask fetch");
    env.check_record(slot, kAborted, 0, tag, 0, 0, 0, "abort in the mask fetch");
    report.check_eq(env.job_starts(), starts, "job starts of a job aborted in its mask fetch");
    report.check_eq(env.fetch_requests(), fetches + 2, "fetches of a job aborted in its mask fetch");
  }

  // a job-fatal event of another unit during the fetch drains it at once
  {
    uint64_t starts = env.job_starts();
    uint64_t fetches = env.fetch_requests();
    tag = next_tag(env);
    unsigned slot = env.tail();
    env.submit(legal_descriptor(env.rng(), tag), JobPlan());
    env.doorbell();
    env.until([&] { return env.fetch_requests() == fetches + 1; }, 2000, "descriptor request");
    env.inject(5, kPsumParity, kUnitAccum, 0x1777);
    env.wait_retirements(index + 1, 5000);
    check_retirement(env, index++, kOk, tag, 1, kPsumParity, kUnitAccum, "fault in the fetch");
    env.check_record(slot, kOk, 1, tag, kPsumParity, kUnitAccum, 0x1777, "fault in the fetch");
    report.check_eq(env.job_starts(), starts + 1, "job starts of a job faulted in its fetch");
    report.check_eq(env.fetch_requests(), fetches + 3, "fetches of a job faulted in its fetch");

    fetches = env.fetch_requests();
    tag = next_tag(env);
    slot = env.tail();
    env.submit(legal_descriptor(env.rng(), tag), JobPlan());
    env.doorbell();
    env.until([&] { return env.fetch_requests() == fetches + 1; }, 2000, "descriptor request");
    env.inject(2, kBadInstr, kUnitCmdproc, 0x3330);
    env.wait_retirements(index + 1, 5000);
    check_retirement(env, index++, kRejected, tag, 0, kBadInstr, kUnitCmdproc, "class 3 in the fetch");
    env.check_record(slot, kRejected, 0, tag, kBadInstr, kUnitCmdproc, 0x3330, "class 3 in the fetch");
    report.check_eq(env.job_starts(), starts + 1, "job starts of a job rejected in its fetch");
    env.set_fetch_latency(6);
  }

  // a fault in the cycles around the end of the mask fetch: before the
  // start the fetch is retried, after it the started job is
  for (unsigned offset = 0; offset <= 4; ++offset) {
    uint64_t starts = env.job_starts();
    uint64_t fetches = env.fetch_requests();
    uint64_t beat = env.last_mask_beat_at();
    tag = next_tag(env);
    unsigned slot = env.tail();
    env.submit(legal_descriptor(env.rng(), tag), JobPlan());
    env.doorbell();
    env.until([&] { return env.last_mask_beat_at() != beat; }, 2000, "mask beat");
    uint64_t at = env.last_mask_beat_at() + offset;
    env.until([&] { return env.now() >= at; }, 10, "fault cycle");
    env.inject(5, kPsumParity, kUnitAccum, 0x2000 + offset);
    env.wait_retirements(index + 1, 5000);
    check_retirement(env, index++, kOk, tag, 1, kPsumParity, kUnitAccum, "fault at the start");
    env.check_record(slot, kOk, 1, tag, kPsumParity, kUnitAccum, 0x2000 + offset,
                     "fault at the start");
    report.check_eq(env.job_starts() - starts, 1, "job starts with a fault at the start");
    report.check_eq(env.fetch_requests() - fetches, offset <= 2 ? 4 : 2,
                    "fetches with a fault at the start");
  }

  // an engine reset waits for held events
  {
    for (unsigned n = 0; n < 12; ++n) {
      for (unsigned source = 1; source <= kUnitSources; ++source) {
        env.inject(source, kScrubDouble, kUnitScrubber, 0x102000 + 64 * source + 8 * n);
      }
    }
    env.run(2);
    env.write(kCtrl, kCtrlEnable | kCtrlEngineReset);
    env.until([&] { return env.read(kStatus) == kStatSweepDone; }, 4000, "engine reset");
    report.check(!env.events_held(), "events held after the engine reset");
  }
  env.check_log("drain cases");
  report.check(env.drains_checked() >= 10, "drains checked %" PRIu64, env.drains_checked());
  report.check(env.rewrites() > 0, "no word was rewritten");
}

// random jobs with bursts of events, rewrites, drops and fetch faults
void test_random_events(Env& env) {
  smn::Report& report = env.report();
  unsigned size = 4 + env.rng().below(12);
  bring_up(env, size);
  unsigned limit = 1 + env.rng().below(3);
  env.write(kRetryLimit, limit);
  env.set_counters(false);
  size_t index = 0;
  for (int batch = 0; batch < 10 && report.ok(); ++batch) {
    env.set_backpressure(env.rng().below(50));
    env.set_rewrite_backpressure(env.rng().below(70));
    env.set_spad_busy(env.rng().below(40));
    env.set_drain_cycles(2 + env.rng().below(30));
    unsigned count = 1 + env.rng().below(size - 1);
    struct Expect {
      unsigned slot;
      uint32_t tag;
      uint8_t status;
      uint8_t retries;
      uint8_t code;
      uint8_t unit;
      uint64_t addr;
    };
    std::vector<Expect> expects;
    for (unsigned j = 0; j < count; ++j) {
      uint32_t tag = next_tag(env);
      JobPlan plan;
      plan.run_cycles = 20 + env.rng().below(60);
      Expect expect{env.tail(), tag, kOk, 0, 0, 0, 0};
      unsigned kind = env.rng().below(100);
      if (kind < 30) {
        // a burst of double-bit errors in every attempt up to some
        unsigned failing = 1 + env.rng().below(limit + 1);
        unsigned words = 1 + env.rng().below(11);
        for (unsigned a = 1; a <= failing; ++a) {
          for (unsigned n = 0; n < words; ++n) {
            uint32_t addr = 0x40000 + 0x2000 * a + 8 * env.rng().below(16);
            plan.faults.push_back({a, 3 + n / 3, 1 + env.rng().below(kUnitSources), kEccDouble,
                                   kUnitSpad, addr});
          }
        }
        // the first fault is the oldest of the lowest source of the first cycle
        unsigned best = kUnitSources + 1;
        for (const Fault& fault : plan.faults) {
          if (fault.attempt == 1 && fault.after == 3) best = std::min(best, fault.source);
        }
        for (const Fault& fault : plan.faults) {
          if (fault.attempt == 1 && fault.after == 3 && fault.source == best) {
            expect.addr = fault.addr;
            break;
          }
        }
        expect.code = kEccDouble;
        expect.unit = kUnitSpad;
        // distinct words decide whether a drain may retry, counting the faults
        // of the first fault's cycle and the next, which the fake command
        // processor raises before the abort stops it
        bool overflow = false;
        unsigned attempts = 0;
        for (unsigned a = 1; a <= failing && !overflow; ++a) {
          std::vector<uint32_t> seen;
          for (const Fault& fault : plan.faults) {
            if (fault.attempt != a || fault.after > 3 + 1) continue;
            uint32_t word = fault.addr >> 3;
            if (std::find(seen.begin(), seen.end(), word) == seen.end()) seen.push_back(word);
          }
          attempts = a;
          if (seen.size() > kRewriteDepth) overflow = true;
        }
        if (overflow || failing > limit) {
          expect.status = kFailed;
          expect.retries = static_cast<uint8_t>(attempts - 1);
        } else {
          expect.retries = static_cast<uint8_t>(failing);
        }
      } else if (kind < 45) {
        // class 1 bursts from every source in one cycle, logged before END
        unsigned after = 2 + env.rng().below(10);
        plan.run_cycles = after + 60;
        unsigned first = 1 + env.rng().below(kUnitSources);
        for (unsigned source = first; source <= kUnitSources; ++source) {
          for (unsigned n = 0; n < 1 + env.rng().below(5); ++n) {
            plan.faults.push_back({1, after, source, kScrubDouble, kUnitScrubber,
                                   0x100000 + 8 * env.rng().below(2048)});
          }
        }
        expect.addr = plan.faults.front().addr;
        expect.code = kScrubDouble;
        expect.unit = kUnitScrubber;
      } else if (kind < 55) {
        // a descriptor read error in the first attempt
        plan.descriptor_errors = 1;
        expect.code = kRdSlverr;
        expect.unit = kUnitDma;
        expect.addr = env.slot_addr(env.tail());
        expect.retries = 1;
      } else if (kind < 65) {
        plan.run_cycles += 100;
        plan.abort_in_run = true;
        plan.abort_after = 1 + env.rng().below(plan.run_cycles - 100);
        expect.status = kAborted;
      }
      env.submit(legal_descriptor(env.rng(), tag), plan);
      expects.push_back(expect);
    }
    env.doorbell();
    env.wait_retirements(index + count, 400000);
    for (const Expect& expect : expects) {
      check_retirement(env, index++, expect.status, expect.tag, expect.retries, expect.code,
                       expect.unit, "random job");
      env.check_record(expect.slot, expect.status, expect.retries, expect.tag, expect.code,
                       expect.unit, expect.addr, "random job");
    }
  }
  env.run(50);
  env.check_log("random events");
  env.check_reg(kJobsDone, static_cast<uint32_t>(index), "JOBS_DONE");
  report.check(env.drains_checked() > 0, "no drain was checked");
}

// the tail moved back onto the slot of the active job, in a ring of 4 whose
// head and tail are 3 and whose other slots still hold their old descriptors
void test_tail_back(Env& env) {
  smn::Report& report = env.report();
  const unsigned size = 4;
  const unsigned last = size - 1;
  enum When { kDuringFetch, kWhileRunning, kAtHeadAdvance, kBeforeAbort, kBeforeEngineReset };
  const char* const names[] = {"during the descriptor fetch", "while the job runs",
                               "in the cycle of the head advance", "before an abort",
                               "before an engine reset"};

  for (unsigned when = kDuringFetch; when <= kBeforeEngineReset; ++when) {
    const char* name = names[when];
    bring_up(env, size);
    env.set_backpressure(0);
    for (unsigned slot = 0; slot < last; ++slot) {
      run_one(env, legal_descriptor(env.rng(), next_tag(env)), JobPlan());
    }
    env.check_reg(kRingHead, last, "RING_HEAD before the tail moves back");
    size_t retired = env.retirements().size();
    uint64_t resets = env.engine_resets();

    // the job in the last slot, with a second one queued behind it while it runs
    uint32_t tag = next_tag(env);
    JobPlan plan;
    plan.run_cycles = when == kAtHeadAdvance ? 40 : 300;
    if (when == kBeforeAbort) {
      plan.abort_in_run = true;
      plan.abort_after = 60;
    }
    env.set_fetch_latency(when == kDuringFetch ? 40 : 6);
    env.fetch_addresses().clear();
    env.submit(legal_descriptor(env.rng(), tag), plan);
    if (when != kDuringFetch && when != kAtHeadAdvance) {
      env.submit(legal_descriptor(env.rng(), next_tag(env)), JobPlan());
    }
    env.doorbell();

    // move the tail back to the head
    if (when == kDuringFetch) {
      env.until([&] { return !env.fetch_addresses().empty(); }, 1000, "descriptor fetch");
      env.write(kRingTail, last);
      report.check(env.fetch_addresses().size() == 1 && !env.cp_running(),
                   "%s: tail written after the descriptor returned", name);
    } else if (when == kAtHeadAdvance) {
      env.until([&] { return env.record_done_due(); }, 2000, "record write");
      env.write_nowait(kRingTail, last);
      env.cycle();
      uint64_t written = env.last_aw_accept();
      env.wait_retirements(retired + 1, 100);
      report.check(env.retirements().size() > retired &&
                       env.retirements()[retired].cycle == written + 1,
                   "%s: tail written at cycle %" PRIu64 ", not in the cycle of the head advance",
                   name, written);
    } else {
      env.until([&] { return env.cp_running(); }, 1000, "job start");
      env.write(kRingTail, last);
      if (when == kBeforeEngineReset) env.write(kCtrl, kCtrlEnable | kCtrlEngineReset);
    }

    // the job retires once and the ring is then empty
    env.wait_retirements(retired + 1, 20000);
    if (when == kBeforeEngineReset) {
      env.until([&] { return env.read(kStatus) == kStatSweepDone; }, 2000, "engine reset");
      report.check_eq(env.engine_resets(), resets + 1, "engine resets");
    }
    env.run(400);
    uint8_t status = when == kBeforeAbort ? kAborted : kOk;
    if (when == kBeforeEngineReset) status = kEngineReset;
    report.check(env.retirements().size() == retired + 1,
                 "%s: %zu retirements after the tail moved back, expected 1", name,
                 env.retirements().size() - retired);
    report.check(env.retirements()[retired].status == status &&
                     env.retirements()[retired].tag == tag,
                 "%s: retired status %u tag 0x%08x, expected status %u tag 0x%08x", name,
                 env.retirements()[retired].status, env.retirements()[retired].tag, status, tag);
    report.check(env.fetch_addresses().size() == 2,
                 "%s: %zu fetches after the tail moved back, expected 2", name,
                 env.fetch_addresses().size());
    uint32_t head = env.read(kRingHead);
    uint32_t tail = env.read(kRingTail);
    report.check(head == 0 && tail == 0, "%s: RING_HEAD %u and RING_TAIL %u, expected 0 and 0",
                 name, head, tail);
  }
}

// RING_SIZE written below the head clears the head with the size
void test_size_write(Env& env) {
  smn::Report& report = env.report();
  for (unsigned size = 2; size <= 5; ++size) {
    bring_up(env, 6);
    env.set_backpressure(0);
    for (int j = 0; j < 5; ++j) run_one(env, legal_descriptor(env.rng(), next_tag(env)), JobPlan());
    env.check_reg(kRingHead, 5, "RING_HEAD after five jobs");
    env.write(kCtrl, 0);
    env.check_reg(kStatus, kStatSweepDone, "STATUS before the size write");

    // RING_HEAD read in the cycle after the write
    env.write_nowait(kRingSize, size);
    env.cycle();
    uint64_t written = env.last_aw_accept();
    env.read_nowait(kRingHead);
    env.until([&] { return !env.port_busy(); }, 100, "size write and head read");
    report.check_eq(env.last_ar_accept(), written + 1, "cycle of the RING_HEAD read");
    uint32_t head = env.read_results().empty() ? 0xdeadbeef : env.read_results().back();
    env.read_results().clear();
    report.check(head == 0, "RING_HEAD 0x%x in the cycle after RING_SIZE %u was written", head,
                 size);
    env.check_reg(kRingSize, size, "RING_SIZE");
    env.check_reg(kRingTail, 0, "RING_TAIL after the size write");

    // the next job runs from slot 0
    env.setup_ring(env.slot_addr(0), size);
    env.write(kCtrl, kCtrlEnable);
    size_t index = env.retirements().size();
    uint32_t tag = next_tag(env);
    unsigned slot = run_one(env, legal_descriptor(env.rng(), tag), JobPlan());
    report.check_eq(slot, 0, "slot of the job after the size write");
    check_retirement(env, index, kOk, tag, 0, 0, 0, "job after the size write");
    env.check_record(slot, kOk, 0, tag, 0, 0, 0, "job after the size write");
    env.check_reg(kRingHead, 1, "RING_HEAD after the job");
  }
}

// An engine reset withdraws a completion record that the DMA holds back, as
// it does for the ID of an orphan that never ends. The job retires
// ENGINE_RESET without a record, the reset completes and the next job runs
// once the record ID is free again.
void test_withdraw_record(Env& env) {
  smn::Report& report = env.report();
  bring_up(env, 8);
  env.set_backpressure(0);
  size_t index = env.retirements().size();
  uint32_t tag = next_tag(env);
  run_one(env, legal_descriptor(env.rng(), tag), JobPlan());
  check_retirement(env, index++, kOk, tag, 0, 0, 0, "job before the held record");

  env.hold_record(true);
  tag = next_tag(env);
  unsigned slot = env.tail();
  env.submit(legal_descriptor(env.rng(), tag), JobPlan());
  uint32_t next = next_tag(env);
  unsigned next_slot = env.tail();
  env.submit(legal_descriptor(env.rng(), next), JobPlan());
  env.doorbell();
  env.until([&] { return env.dut()->rec_valid != 0; }, 5000, "record request");
  env.run(3000);
  report.check(env.dut()->rec_valid != 0, "record request dropped while held back");
  report.check_eq(env.retirements().size(), index, "retirements while the record is held back");
  env.check_reg(kStatus, kStatSweepDone | kStatBusy, "STATUS while the record is held back");

  uint64_t resets = env.engine_resets();
  env.write(kCtrl, kCtrlEnable | kCtrlEngineReset);
  env.wait_retirements(index + 1, 5000);
  check_retirement(env, index++, kEngineReset, tag, 0, 0, 0, "job whose record was held back");
  report.check(!env.record_written(slot), "record written for the job whose record was held back");
  report.check_eq(env.record_withdrawals(), 1, "record withdrawals");
  check_last(env, kEngineReset, 0, 0, 0, tag, "job whose record was held back");
  env.check_reg(kRingHead, next_slot, "RING_HEAD after the withdrawn record");
  env.until([&] { return (env.read(kStatus) & kStatResetting) == 0; }, 3000, "reset end");
  report.check_eq(env.engine_resets(), resets + 1, "engine resets with the record held back");

  // the late response frees the record ID
  env.hold_record(false);
  env.wait_retirements(index + 1, 20000);
  check_retirement(env, index++, kOk, next, 0, 0, 0, "job after the withdrawn record");
  env.check_record(next_slot, kOk, 0, next, 0, 0, 0, "job after the withdrawn record");
  env.check_reg(kRingHead, env.tail(), "RING_HEAD after the job after the withdrawn record");
  env.check_reg(kJobsDone, 3, "JOBS_DONE after the withdrawn record");
  env.check_reg(kStatus, kStatSweepDone, "STATUS after the withdrawn record");
  env.check_log("withdrawn record");
}

// An ABORT or an engine reset withdraws a descriptor or mask request that
// the DMA holds back. The job never starts and retires as for an abort
// during its fetch, and the next job is fetched once the fetch ID is free.
void test_withdraw_fetch(Env& env) {
  smn::Report& report = env.report();
  for (unsigned round = 0; round < 4; ++round) {
    bool mask = (round & 1) != 0;
    bool engine_reset = (round & 2) != 0;
    std::string name = std::string(mask ? "mask" : "descriptor") + " request held back under " +
                       (engine_reset ? "ENGINE_RESET" : "ABORT");
    auto label = [&](const char* what) { return name + ": " + what; };

    bring_up(env, 8);
    env.set_backpressure(0);
    size_t index = env.retirements().size();
    uint32_t tag = next_tag(env);
    unsigned slot = env.tail();
    env.submit(legal_descriptor(env.rng(), tag), JobPlan());
    uint32_t next = next_tag(env);
    unsigned next_slot = env.tail();
    env.submit(legal_descriptor(env.rng(), next), JobPlan());
    uint64_t fetches = env.fetch_requests();
    uint64_t withdrawals = env.fetch_withdrawals();
    uint64_t starts = env.job_starts();
    uint64_t resets = env.engine_resets();
    env.fetch_addresses().clear();
    if (!mask) env.hold_fetch(true);
    env.doorbell();
    if (mask) {
      env.until([&] { return env.fetch_requests() == fetches + 1; }, 1000,
                label("descriptor request").c_str());
      env.hold_fetch(true);
    }
    env.until([&] { return env.dut()->fetch_req_valid != 0; }, 1000, label("request").c_str());
    env.run(3000);
    report.check(env.dut()->fetch_req_valid != 0 && env.dut()->fetch_req_beats == (mask ? 2u : 1u),
                 "%s: request not held", name.c_str());
    report.check_eq(env.retirements().size(), index, label("retirements while held").c_str());

    env.write(kCtrl, kCtrlEnable | (engine_reset ? kCtrlEngineReset : kCtrlAbort));
    env.wait_retirements(index + 1, 5000);
    uint32_t seen_tag = mask ? tag : 0;
    uint8_t status = engine_reset ? kEngineReset : kAborted;
    check_retirement(env, index++, status, seen_tag, 0, 0, 0, name.c_str());
    if (engine_reset) {
      report.check(!env.record_written(slot), "%s: record written", name.c_str());
    } else {
      env.check_record(slot, kAborted, 0, seen_tag, 0, 0, 0, name.c_str());
    }
    check_last(env, status, 0, 0, 0, seen_tag, name.c_str());
    report.check_eq(env.fetch_withdrawals() - withdrawals, 1, label("withdrawals").c_str());
    report.check_eq(env.fetch_requests() - fetches, mask ? 1 : 0, label("fetches").c_str());
    report.check_eq(env.job_starts() - starts, 0, label("job starts").c_str());
    env.check_reg(kRingHead, next_slot, label("RING_HEAD").c_str());
    if (engine_reset) {
      env.until([&] { return (env.read(kStatus) & kStatResetting) == 0; }, 3000,
                label("reset end").c_str());
      report.check_eq(env.engine_resets(), resets + 1, label("engine resets").c_str());
    }

    // the late response frees the fetch ID
    env.hold_fetch(false);
    env.wait_retirements(index + 1, 20000);
    check_retirement(env, index++, kOk, next, 0, 0, 0, label("next job").c_str());
    env.check_record(next_slot, kOk, 0, next, 0, 0, 0, label("next job").c_str());
    std::vector<uint64_t> want;
    if (mask) want.push_back(env.slot_addr(slot));
    want.push_back(env.slot_addr(next_slot));
    want.push_back(0x7f00000000ull + 64ull * next_slot);
    report.check(env.fetch_addresses() == want, "%s: %zu fetches, expected %zu", name.c_str(),
                 env.fetch_addresses().size(), want.size());
    env.check_reg(kRingHead, env.tail(), label("RING_HEAD after the next job").c_str());
    env.check_reg(kStatus, kStatSweepDone, label("STATUS after the next job").c_str());
    env.check_log(name.c_str());
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  smn::Report report(context.get(), "ctrl_regs");
  auto dut = std::make_unique<Vsmn_ctrl_tb>(context.get());
  Env env(context.get(), dut.get(), &report);

  const std::string& name = report.name();
  if (name == "ctrl_regs") {
    test_regs(env);
  } else if (name == "ctrl_ring") {
    test_ring(env);
  } else if (name == "ctrl_desc") {
    test_desc(env);
  } else if (name == "ctrl_errors") {
    test_errors(env);
  } else if (name == "ctrl_reset") {
    test_reset(env);
  } else if (name == "ctrl_random") {
    test_random(env);
  } else if (name == "ctrl_events") {
    test_events(env);
  } else if (name == "ctrl_drain") {
    test_drain(env);
  } else if (name == "ctrl_random_events") {
    test_random_events(env);
  } else if (name == "ctrl_reset_wait") {
    test_reset_wait(env);
  } else if (name == "ctrl_reset_fetch") {
    test_reset_fetch(env);
  } else if (name == "ctrl_tail_back") {
    test_tail_back(env);
  } else if (name == "ctrl_size_write") {
    test_size_write(env);
  } else if (name == "ctrl_withdraw_record") {
    test_withdraw_record(env);
  } else if (name == "ctrl_withdraw_fetch") {
    test_withdraw_fetch(env);
  } else {
    report.fail("unknown test %s", name.c_str());
  }
  env.run(5);
  dut->final();
  return report.finish();
}
