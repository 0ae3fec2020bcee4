#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "smn_cases.h"
#include "smn_fault_env.h"
#include "smn_regs.h"

namespace smn {
namespace {

using namespace fault;

constexpr uint64_t kSettleLimit = 100000;

// slots whose descriptors were read since mark, in order
std::vector<unsigned> descriptor_reads(Env& env, size_t mark) {
  std::vector<unsigned> slots;
  uint64_t base = env.slot_address(0);
  uint64_t end = base + (kProgBase - kRingBase);
  const auto& reads = env.mem.read_addresses;
  for (size_t i = mark; i < reads.size(); ++i) {
    if (reads[i].id == 0 && reads[i].address >= base && reads[i].address < end) {
      slots.push_back(static_cast<unsigned>((reads[i].address - base) / 64));
    }
  }
  return slots;
}

std::string slot_list(const std::vector<unsigned>& slots) {
  std::string text;
  for (unsigned slot : slots) text += (text.empty() ? "" : " ") + std::to_string(slot);
  return text.empty() ? "none" : text;
}

bool check_descriptor_reads(Env& env, size_t mark, const std::vector<unsigned>& expected, const char* what) {
  std::vector<unsigned> got = descriptor_reads(env, mark);
  return env.report().check(got == expected, "%s: descriptors read from slots %s, expected %s", what,
                            slot_list(got).c_str(), slot_list(expected).c_str());
}

// Waits until head equals tail and no job is active. A block that fetches
// slots nobody submitted gets there too, once its head has gone round.
bool settle(Env& env, const char* what) {
  uint64_t start = env.now();
  while (env.running()) {
    uint32_t head = env.read(kRegRingHead);
    uint32_t tail = env.read(kRegRingTail);
    uint32_t status = env.read(kRegStatus);
    if (head == tail && !(status & kStatusBusy)) return true;
    if (env.now() - start > kSettleLimit) {
      env.report().fail("%s: ring not empty and idle within %" PRIu64 " cycles: head %u tail %u STATUS 0x%x", what,
                        kSettleLimit, head, tail, status);
      return false;
    }
    env.idle(40);
  }
  return false;
}

// ring empty at the model's head, nothing started since and the port quiet
void check_ring_idle(Env& env, const char* what) {
  uint32_t done = env.read(kRegJobsDone);
  env.idle(1000);
  uint32_t head = env.read(kRegRingHead);
  uint32_t tail = env.read(kRegRingTail);
  uint32_t status = env.read(kRegStatus);
  env.report().check(head == env.model.ring_head() && tail == head,
                     "%s: RING_HEAD %u and RING_TAIL %u, expected both %u", what, head, tail, env.model.ring_head());
  env.report().check(!(status & kStatusBusy), "%s: BUSY set 1000 cycles after the ring emptied (STATUS 0x%x)", what, status);
  env.report().check_eq(env.read(kRegJobsDone), done, "JOBS_DONE 1000 cycles after the ring emptied");
  env.report().check(env.mem.outstanding() == 0, "%s: %u AXI transactions outstanding", what, env.mem.outstanding());
}

// Software has read the records and outputs, and clears them, so that a
// job run again shows in the memory image.
void consume(Env& env, const std::vector<Job>& jobs) {
  std::vector<uint8_t> zero(kRecordOffset, 0);
  for (const Job& job : jobs) {
    env.poke(env.slot_address(job.slot) + kRecordOffset, zero.data(), zero.size());
    for (const PlacedGemm& placed : job.gemms) {
      std::vector<uint8_t> clear(y_bytes(placed), 0);
      env.poke(placed.y_mem, clear.data(), clear.size());
    }
  }
}

// jobs OK in slots 0 to 2 of a ring of four, so head and tail are 3
std::vector<Job> fill_three(Env& env, Layout& layout, uint32_t& tag) {
  const unsigned unit = gemm_unit(env.build);
  std::vector<Job> jobs;
  for (unsigned i = 0; i < 3; ++i) jobs.push_back(gemm_job(env, layout, tag++, {make_gemm(env, 16, 2 * unit, unit)}));
  env.ring_doorbell();
  env.wait_idle(400000);
  env.run_model();
  for (const JobResult& result : env.results) env.report().check_eq(result.status, kStatusOk, "job before the tail moves");
  env.compare_memory("before the tail moves");
  env.report().check_eq(env.read(kRegRingHead), 3, "RING_HEAD before the tail moves");
  consume(env, jobs);
  return jobs;
}

void check_retired(Env& env, size_t before, const std::vector<uint32_t>& tags, const char* what) {
  bool same = env.results.size() - before == tags.size();
  for (size_t i = 0; same && i < tags.size(); ++i) {
    same = env.results[before + i].tag == tags[i] && env.results[before + i].status == kStatusOk;
  }
  env.report().check(same, "%s: the model retired %zu jobs, expected %zu, all OK", what, env.results.size() - before,
                     tags.size());
}

// tail moved back during the descriptor read of the head

void test_ring_tail_fetch(Env& env) {
  bring_up(env, 4);
  Layout layout;
  uint32_t tag = 0x61000;
  fill_three(env, layout, tag);
  const unsigned unit = gemm_unit(env.build);

  Job job = gemm_job(env, layout, tag++, {make_gemm(env, 16, 2 * unit, unit)});
  uint64_t slot = env.slot_address(job.slot);
  size_t held = env.mem.held_addresses.size();
  size_t mark = env.mem.read_addresses.size();
  size_t before = env.results.size();
  env.mem.hold_rules.push_back({false, slot, slot + 32, 0, 1});
  env.ring_doorbell();
  if (!run_until(env, [&] { return env.mem.held_addresses.size() > held; }, 20000, "descriptor read of slot 3")) return;

  env.write(kRegRingTail, job.slot);
  env.model.set_tail(job.slot, true);
  env.set_tail_index(job.slot + 1);
  env.idle(2 + env.random().below(12));
  env.mem.release_held();

  if (!settle(env, "tail moved back during the fetch")) return;
  env.run_model();
  check_retired(env, before, {job.tag}, "tail moved back during the fetch");
  check_descriptor_reads(env, mark, {job.slot}, "tail moved back during the fetch");
  check_ring_idle(env, "tail moved back during the fetch");
  finish_checks(env);
}

// tail moved back while the head's job runs, withdrawing the job behind it

void test_ring_tail_running(Env& env) {
  bring_up(env, 4);
  Layout layout;
  uint32_t tag = 0x61100;
  fill_three(env, layout, tag);
  const unsigned unit = gemm_unit(env.build);

  Job running = gemm_job(env, layout, tag++, {make_gemm(env, 16, 2 * unit, unit)});
  Job withdrawn = gemm_job(env, layout, tag++, {make_gemm(env, 16, unit, unit)});
  uint64_t x = instr_memory(running.program[0]);
  size_t held = env.mem.held_addresses.size();
  size_t mark = env.mem.read_addresses.size();
  size_t before = env.results.size();
  env.mem.hold_rules.push_back({false, x, x + 64, 1, 1});
  env.ring_doorbell();
  env.report().check_eq(env.tail(), 1, "tail after the second job");
  if (!run_until(env, [&] { return env.mem.held_addresses.size() > held; }, 40000, "LOAD read of the running job")) return;

  env.write(kRegRingTail, running.slot);
  env.model.set_tail(running.slot, true);
  env.set_tail_index(running.slot + 1);
  env.idle(2 + env.random().below(40));
  env.mem.release_held();

  if (!settle(env, "tail moved back while the job runs")) return;
  env.run_model();
  check_retired(env, before, {running.tag}, "tail moved back while the job runs");
  check_descriptor_reads(env, mark, {running.slot}, "tail moved back while the job runs");
  env.report().check_eq(env.mem.memory.read32(env.slot_address(withdrawn.slot) + kRecordOffset), 0,
                        "record word of the withdrawn job");
  check_ring_idle(env, "tail moved back while the job runs");
  finish_checks(env);
}

// doorbell writes around the retirement of the running job

// An END job whose record response is held. Its release and a register
// access are placed shift cycles apart, and the cycle of the response is
// the reference of every offset below.
struct HeldRecord {
  Job job;
  size_t held = 0;
  size_t responses = 0;

  void queue(Env& env, Layout& layout, uint32_t tag) {
    job = queue_program(env, layout, tag, 8, {instr_end()});
    uint64_t record = env.slot_address(job.slot) + kRecordOffset;
    held = env.mem.held_addresses.size();
    responses = env.record_responses.size();
    env.mem.hold_rules.push_back({true, record, record + 32, 4, 1});
  }

  bool release(Env& env, int shift, const std::function<void()>& access) {
    if (!run_until(env, [&] { return env.mem.held_addresses.size() > held; }, 20000, "record address")) return false;
    // the record's single data beat follows its address at once, since the
    // memory never stalls WREADY here
    env.idle(16);
    int release_at = std::max(0, -shift);
    int access_at = std::max(0, shift);
    for (int i = 0; i <= std::max(release_at, access_at) && env.running(); ++i) {
      if (i == release_at) env.mem.release_held();
      if (i == access_at) access();
      env.cycle();
    }
    while (env.lite_busy() && env.running()) env.cycle();
    return env.running();
  }

  bool response(Env& env, uint64_t& cycle) const {
    if (!env.report().check(env.record_responses.size() > responses, "record response of job 0x%x not seen", job.tag)) {
      return false;
    }
    cycle = env.record_responses[responses];
    return true;
  }
};

void test_ring_tail_retire(Env& env) {
  bring_up(env, 8);
  Layout layout;
  env.lite_gap = 0;
  env.mem.settings.aw_stall = 0;
  env.mem.settings.w_stall = 0;
  env.mem.settings.b_gap = 0;
  uint32_t tag = 0x62000;

  // Calibration: a RING_HEAD read at each offset from the record response.
  // The head advances at the edge after the last offset whose read still
  // returns the old head.
  std::map<int64_t, bool> advanced;
  unsigned new_heads = 0;
  for (int shift = -4; shift < 40 && new_heads < 3 && env.running(); ++shift) {
    HeldRecord round;
    round.queue(env, layout, tag++);
    unsigned head = round.job.slot;
    env.ring_doorbell();
    if (!round.release(env, shift, [&] { env.start_read(kRegRingHead, 0); })) return;
    uint32_t value = env.last_read();
    uint64_t read_cycle = env.lite_read_accept_cycle();
    uint64_t response = 0;
    if (!settle(env, "calibration") || !round.response(env, response)) return;
    env.run_model();
    int64_t offset = static_cast<int64_t>(read_cycle) - static_cast<int64_t>(response);
    bool moved = value == (head + 1) % env.ring_size();
    if (!env.report().check(moved || value == head, "calibration: RING_HEAD %u read, expected %u or %u", value, head,
                            (head + 1) % env.ring_size())) {
      return;
    }
    advanced[offset] = moved;
    if (moved) ++new_heads;
  }
  int64_t last_old = INT64_MIN;
  int64_t first_new = INT64_MAX;
  for (const auto& entry : advanced) {
    if (!entry.second) last_old = std::max(last_old, entry.first);
    if (entry.second) first_new = std::min(first_new, entry.first);
  }
  if (!env.report().check(last_old != INT64_MIN && first_new == last_old + 1,
                          "calibration: RING_HEAD reads show no single cycle of advance (last old head at offset %" PRId64
                          ", first new at %" PRId64 ")",
                          last_old, first_new)) {
    return;
  }
  const int64_t retire = last_old;
  std::printf("head advance at offset %" PRId64 " from the record response\n", retire);

  // Sweep: job h retiring with job h+1 queued, and a doorbell of h+1 that
  // withdraws the queued job. Taken before the retirement or before the
  // fetch of slot h+1, the ring is then empty at h+1. Taken once that fetch
  // has started, job h+1 runs and retires, and the ring is empty at h+2.
  std::map<int64_t, unsigned> landed;
  std::map<int64_t, unsigned> lags;
  unsigned withdrawn = 0;
  unsigned fetched = 0;
  for (int shift = static_cast<int>(retire) - 6; shift < static_cast<int>(retire) + 24 && env.running(); ++shift) {
    HeldRecord round;
    round.queue(env, layout, tag++);
    Job queued = queue_program(env, layout, tag++, 8, {instr_end()});
    unsigned head = round.job.slot;
    unsigned next = queued.slot;
    size_t mark = env.mem.read_addresses.size();
    uint32_t done = env.read(kRegJobsDone);
    env.ring_doorbell();
    if (!round.release(env, shift, [&] { env.start_write(kRegRingTail, next, 0xf, 0); })) return;
    uint64_t written = std::max(env.lite_write_accept_cycle(), env.lite_write_data_cycle());
    if (!settle(env, "doorbell around the retirement")) return;
    uint64_t response = 0;
    if (!round.response(env, response)) return;
    int64_t offset = static_cast<int64_t>(written) - static_cast<int64_t>(response);
    char what[96];
    std::snprintf(what, sizeof what, "doorbell at offset %" PRId64 " (head advance at %" PRId64 ")", offset, retire);
    ++landed[offset];
    ++lags[offset - shift];

    std::vector<unsigned> reads = descriptor_reads(env, mark);
    bool ran = std::count(reads.begin(), reads.end(), next) != 0;
    std::vector<unsigned> expected = {head};
    std::vector<uint32_t> tags = {round.job.tag};
    std::printf("%s: slots read %s\n", what, slot_list(reads).c_str());
    if (ran) {
      expected.push_back(next);
      tags.push_back(queued.tag);
      ++fetched;
    } else {
      ++withdrawn;
    }
    size_t before = env.results.size();
    env.results.push_back(env.model.run_job());
    env.model.set_tail(next, ran);
    env.run_model();
    env.set_tail_index(ran ? next + 1 : next);

    if (!check_descriptor_reads(env, mark, expected, what)) return;
    env.report().check(!ran || offset > retire - 2, "%s: the withdrawn job ran although the doorbell came first", what);
    check_retired(env, before, tags, what);
    env.report().check_eq(env.read(kRegJobsDone), done + tags.size(), "JOBS_DONE after the round");
    check_ring_idle(env, what);
    if (!env.compare_memory(what)) return;
  }

  std::string offsets;
  for (const auto& entry : landed) offsets += " " + std::to_string(entry.first);
  std::printf("doorbell offsets:%s, %u withdrawn and %u fetched\n", offsets.c_str(), withdrawn, fetched);
  for (int64_t offset = retire - 2; offset <= retire + 2; ++offset) {
    env.report().check(landed.count(offset) != 0, "no doorbell landed at offset %" PRId64 " (head advance at %" PRId64 ")",
                       offset, retire);
  }
  env.report().check(withdrawn != 0 && fetched != 0, "the sweep gave %u withdrawn and %u fetched jobs, expected both",
                     withdrawn, fetched);
  if (!env.report().check(lags.size() == 1, "doorbells landed %zu different cycles after they were placed", lags.size())) return;
  const int64_t lag = lags.begin()->first;

  // Tail moved back onto the retiring slot, up to the cycle of the head
  // advance, with a job queued behind. The tail then advances with the
  // head, so the queued job is withdrawn and the ring is empty at h+1. A
  // write after the advance would submit every other slot instead.
  std::map<int64_t, unsigned> onto_head;
  for (int shift = static_cast<int>(retire - lag) - 6; shift <= static_cast<int>(retire - lag) && env.running(); ++shift) {
    HeldRecord round;
    round.queue(env, layout, tag++);
    queue_program(env, layout, tag++, 8, {instr_end()});
    unsigned head = round.job.slot;
    size_t mark = env.mem.read_addresses.size();
    uint32_t done = env.read(kRegJobsDone);
    env.ring_doorbell();
    if (!round.release(env, shift, [&] { env.start_write(kRegRingTail, head, 0xf, 0); })) return;
    uint64_t written = std::max(env.lite_write_accept_cycle(), env.lite_write_data_cycle());
    if (!settle(env, "tail moved back onto the retiring slot")) return;
    uint64_t response = 0;
    if (!round.response(env, response)) return;
    int64_t offset = static_cast<int64_t>(written) - static_cast<int64_t>(response);
    char what[112];
    std::snprintf(what, sizeof what, "tail onto the retiring slot at offset %" PRId64 " (head advance at %" PRId64 ")", offset,
                  retire);
    std::printf("%s: slots read %s\n", what, slot_list(descriptor_reads(env, mark)).c_str());
    ++onto_head[offset];

    size_t before = env.results.size();
    env.model.set_tail(head, true);
    env.run_model();
    env.set_tail_index(head + 1);
    if (!check_descriptor_reads(env, mark, {head}, what)) return;
    check_retired(env, before, {round.job.tag}, what);
    env.report().check_eq(env.read(kRegJobsDone), done + 1, "JOBS_DONE after the round");
    check_ring_idle(env, what);
    if (!env.compare_memory(what)) return;
  }
  env.report().check(onto_head.count(retire) != 0 && onto_head.rbegin()->first == retire,
                     "no tail write onto the retiring slot landed in the cycle of the head advance (offset %" PRId64 ")",
                     retire);
  finish_checks(env);
}

// completion record with no response

enum class Withheld { kResponse, kLateResponse, kData };

// index in env.writes of the record's address since mark, or -1
long record_address(Env& env, uint64_t record, size_t mark) {
  for (size_t i = mark; i < env.writes.size(); ++i) {
    if (env.writes[i].id == 4 && env.writes[i].address == record) return static_cast<long>(i);
  }
  return -1;
}

// STATUS read accepted at the given edge, with the register port idle
bool status_at(Env& env, uint64_t edge, uint32_t& status) {
  while (env.running() && env.now() + 1 < edge) env.cycle();
  env.start_read(kRegStatus, 0);
  while (env.lite_busy() && env.running()) env.cycle();
  status = env.last_read();
  return env.report().check(env.lite_read_accept_cycle() == edge, "STATUS read accepted at cycle %" PRIu64 ", not %" PRIu64,
                            env.lite_read_accept_cycle(), edge);
}

// A job whose record gets no response or no WREADY, with the next job
// queued behind it. STATUS is read sample cycles after AXI_TIMEOUT has
// passed from the record's address handshake: BUSY clears at +2 and
// HALTED rises at +3.
void timeout_round(Env& env, Layout& layout, uint32_t tag, Withheld withheld, unsigned sample) {
  const unsigned unit = gemm_unit(env.build);
  const uint32_t timeout = 150 + env.random().below(251);
  env.write(kRegAxiTimeout, timeout);
  std::printf("job 0x%x: AXI_TIMEOUT %u, STATUS read at +%u\n", tag, timeout, sample);

  Job job = gemm_job(env, layout, tag, {make_gemm(env, 16, 2 * unit, unit)});
  Job next = gemm_job(env, layout, tag + 1, {make_gemm(env, 16, unit, 2 * unit)});
  uint64_t record = env.slot_address(job.slot) + kRecordOffset;
  HoldRule rule{true, record, record + 32, 4, 1};
  rule.data = withheld == Withheld::kData;
  env.mem.hold_rules.push_back(rule);
  env.expect_orphans = true;
  size_t writes_mark = env.writes.size();
  size_t reads_mark = env.mem.read_addresses.size();
  size_t windows = env.fault_windows.size();
  uint32_t faults = env.read(kRegFaultCount);
  uint32_t done = env.read(kRegJobsDone);
  env.ring_doorbell();
  if (!run_until(env, [&] { return record_address(env, record, writes_mark) >= 0; }, 200000, "record address")) return;
  long record_index = record_address(env, record, writes_mark);
  uint64_t handshake = env.writes[record_index].cycle;

  // retirement and halt
  uint32_t status = 0;
  if (!status_at(env, handshake + timeout + sample, status)) return;
  uint32_t expected = sample < 2 ? kStatusSweepDone | kStatusBusy : sample < 3 ? kStatusSweepDone : kStatusSweepDone | kStatusHalted;
  env.report().check(status == expected, "STATUS 0x%x at AXI_TIMEOUT + %u cycles after the record address, expected 0x%x",
                     status, sample, expected);
  uint64_t start = env.now();
  status = env.read(kRegStatus);
  while (env.running() && (status & kStatusBusy) && env.now() - start < 20000) status = env.read(kRegStatus);
  if (!env.report().check(status == (kStatusSweepDone | kStatusHalted),
                          "STATUS 0x%x %" PRIu64 " cycles after the record address (AXI_TIMEOUT %u), RING_HEAD %u, "
                          "JOBS_DONE %u",
                          status, env.now() - handshake, timeout, env.read(kRegRingHead), env.read(kRegJobsDone))) {
    return;
  }
  env.report().check_eq(env.read(kRegJobsDone), done + 1, "JOBS_DONE after the record time-out");
  env.report().check_eq(env.mem.outstanding(), 1, "AXI transactions outstanding after the record time-out");
  check_descriptor_reads(env, reads_mark, {job.slot}, "halted by the record time-out");
  expect_entries(env, faults, {{kEvAxiTimeout, kUnitDma, record, true, 1, job.tag}}, "record time-out");
  uint64_t posted = windows < env.fault_windows.size() ? env.fault_windows[windows].posted : 0;
  env.report().check(posted >= handshake + timeout && posted <= handshake + timeout + 32,
                     "fault interrupt %" PRIu64 " cycles after the record address, AXI_TIMEOUT is %u", posted - handshake,
                     timeout);
  env.run_model([&](unsigned slot) {
    JobScript script;
    script.record_error = slot == job.slot;
    return script;
  });
  env.report().check(env.model.halted() && env.results.back().tag == job.tag, "the model stopped at the record time-out");
  check_counters(env);
  clear_fault_irq(env);

  // engine reset with the orphan outstanding; in the late case ENABLE stays
  // clear, so the response comes before the next job starts
  bool late = withheld == Withheld::kLateResponse;
  env.write(kRegCtrl, late ? kCtrlEngineReset : kCtrlEnable | kCtrlEngineReset);
  env.model.engine_reset();
  start = env.now();
  status = env.read(kRegStatus);
  while (env.running() && (status & kStatusResetting) && env.now() - start < 10000) status = env.read(kRegStatus);
  if (!env.report().check((status & ~kStatusBusy) == kStatusSweepDone,
                          "STATUS 0x%x %" PRIu64 " cycles after the engine reset request", status, env.now() - start)) {
    return;
  }
  env.report().check_eq(env.mem.outstanding_writes(), 1, "orphaned record outstanding after the engine reset");

  if (late) {
    env.mem.release_held();
    env.idle(200);
    env.report().check_eq(env.mem.outstanding(), 0, "late record response taken");
    env.report().check_eq(env.read(kRegStatus), kStatusSweepDone, "STATUS after the late record response");
    env.report().check_eq(env.read(kRegFaultCount), faults + 1, "FAULT_COUNT after the late record response");
    env.report().check_eq(env.read(kRegJobsDone), done + 1, "JOBS_DONE after the late record response");
    env.write(kRegCtrl, kCtrlEnable);
  }

  // the next job
  if (withheld == Withheld::kResponse) {
    // its output lands, but its record waits on the orphan's ID
    uint64_t y = next.gemms[0].y_mem;
    uint64_t y_end = y + y_bytes(next.gemms[0]);
    auto landed = [&] {
      for (size_t i = writes_mark; i < env.writes.size(); ++i) {
        if (env.writes[i].id == 3 && env.writes[i].address >= y && env.writes[i].address < y_end) {
          return env.mem.outstanding_writes() == 1;
        }
      }
      return false;
    };
    if (!run_until(env, landed, 200000, "output of the job after the engine reset")) return;
    env.idle(2000);
    for (size_t i = record_index + 1; i < env.writes.size(); ++i) {
      env.report().check(env.writes[i].id != 4, "record address 0x%" PRIx64 " issued at cycle %" PRIu64 " on the orphan's ID",
                         env.writes[i].address, env.writes[i].cycle);
    }
    env.mem.release_held();
  } else if (withheld == Withheld::kData) {
    // no write address until the orphan's data has gone
    uint64_t weights = next.gemms[0].fields.weight_addr;
    auto fetched = [&] {
      const auto& reads = env.mem.read_addresses;
      return std::any_of(reads.begin() + reads_mark, reads.end(),
                         [&](const ReadAddress& read) { return read.id == 2 && read.address == weights; });
    };
    if (!run_until(env, fetched, 200000, "weights of the job after the engine reset")) return;
    env.idle(3000);
    env.report().check_eq(env.writes.size() - record_index - 1, 0, "write addresses issued before the orphan's data");
    env.report().check(env.read(kRegStatus) & kStatusBusy, "job after the engine reset not active");
    env.mem.release_held();
  }
  env.wait_idle(400000);
  env.idle(200);
  env.expect_orphans = false;
  env.run_model();
  env.report().check(env.results.back().tag == next.tag && env.results.back().status == kStatusOk,
                     "job 0x%x after the engine reset retired 0x%x with status %u", next.tag, env.results.back().tag,
                     env.results.back().status);
  check_descriptor_reads(env, reads_mark, {job.slot, next.slot}, "after the engine reset");
  check_counters(env);
}

void record_timeout(Env& env, Withheld withheld, const std::vector<unsigned>& samples) {
  bring_up(env);
  Layout layout;
  uint32_t tag = 0x63000;
  for (unsigned sample : samples) {
    if (!env.running() || !env.report().ok()) break;
    timeout_round(env, layout, tag, withheld, sample);
    tag += 2;
  }
  env.compare_memory();
  env.check_registers();
  env.check_quiet();
  check_windows(env, kRecoveryBound);
}

void test_record_timeout(Env& env) { record_timeout(env, Withheld::kResponse, {2}); }
void test_record_timeout_late(Env& env) { record_timeout(env, Withheld::kLateResponse, {1, 2, 3}); }
void test_record_timeout_wready(Env& env) { record_timeout(env, Withheld::kData, {3}); }

// requests held back by an orphan and met by an engine reset or ABORT

// polls STATUS until the bits in mask read want
bool poll_status(Env& env, uint32_t mask, uint32_t want, uint64_t limit, const char* what, uint32_t& status) {
  uint64_t start = env.now();
  status = env.read(kRegStatus);
  while (env.running() && (status & mask) != want) {
    if (env.now() - start > limit) {
      env.report().fail("%s: STATUS 0x%x after %" PRIu64 " cycles, RING_HEAD %u, JOBS_DONE %u", what, status,
                        env.now() - start, env.read(kRegRingHead), env.read(kRegJobsDone));
      return false;
    }
    env.idle(16);
    status = env.read(kRegStatus);
  }
  return env.running();
}

unsigned reads_on(Env& env, unsigned id, size_t mark) {
  const auto& reads = env.mem.read_addresses;
  return static_cast<unsigned>(
      std::count_if(reads.begin() + mark, reads.end(), [&](const ReadAddress& read) { return read.id == id; }));
}

bool record_clear(Env& env, uint64_t record) {
  for (unsigned i = 0; i < 8; ++i) {
    if (env.mem.memory.read32(record + 4 * i)) return false;
  }
  return true;
}

uint32_t random_timeout(Env& env) {
  uint32_t timeout = 150 + env.random().below(251);
  env.write(kRegAxiTimeout, timeout);
  std::printf("AXI_TIMEOUT %u\n", timeout);
  return timeout;
}

// engine reset of a halted engine, leaving the orphan outstanding
bool reset_halted(Env& env, const char* what) {
  env.write(kRegCtrl, kCtrlEnable | kCtrlEngineReset);
  env.model.engine_reset();
  uint32_t status = 0;
  if (!poll_status(env, kStatusResetting | kStatusHalted, 0, 10000, what, status)) return false;
  return env.report().check(env.mem.outstanding() == 1, "%s: %u AXI transactions outstanding, expected the orphan alone",
                            what, env.mem.outstanding());
}

// nothing fetched, retired or written for 1,000 cycles, and the register port answers
void check_still(Env& env, const char* what) {
  uint32_t done = env.read(kRegJobsDone);
  size_t reads = env.mem.read_addresses.size();
  size_t writes = env.writes.size();
  env.idle(1000);
  env.report().check_eq(env.read(kRegId), SMN_ID_VALUE, "ID read after the withdrawal");
  env.report().check_eq(env.read(kRegStatus), kStatusSweepDone, "STATUS 1,000 cycles after the withdrawal");
  env.report().check_eq(env.read(kRegJobsDone), done, "JOBS_DONE 1,000 cycles after the withdrawal");
  env.report().check(env.mem.read_addresses.size() == reads && env.writes.size() == writes,
                     "%s: %zu reads and %zu writes issued with the ring empty", what,
                     env.mem.read_addresses.size() - reads, env.writes.size() - writes);
}

// the late response, then a job that must run as usual
void run_after_orphan(Env& env, Layout& layout, uint32_t tag) {
  const unsigned unit = gemm_unit(env.build);
  uint32_t faults = env.read(kRegFaultCount);
  env.mem.release_held();
  if (!run_until(env, [&] { return env.mem.outstanding() == 0; }, 2000, "late response of the orphan")) return;
  env.expect_orphans = false;
  env.idle(100);
  env.report().check_eq(env.read(kRegFaultCount), faults, "FAULT_COUNT after the late response");
  env.report().check_eq(env.read(kRegStatus), kStatusSweepDone, "STATUS after the late response");

  Job next = gemm_job(env, layout, tag, {make_gemm(env, 16, 2 * unit, unit)});
  size_t mark = env.mem.read_addresses.size();
  env.ring_doorbell();
  env.wait_idle(400000);
  env.run_model();
  env.report().check(env.results.back().tag == next.tag && env.results.back().status == kStatusOk,
                     "job 0x%x after the late response retired 0x%x with status %u", next.tag, env.results.back().tag,
                     env.results.back().status);
  check_descriptor_reads(env, mark, {next.slot}, "after the late response");
  check_counters(env);
  finish_checks(env);
  check_windows(env, kRecoveryBound);
}

// A record write that never gets its response times out and leaves its job
// ENGINE_FAULT. After an engine reset the next job runs and its record waits
// on the orphan's ID until a second engine reset withdraws it.
void test_record_orphan_reset(Env& env) {
  bring_up(env);
  Layout layout;
  const unsigned unit = gemm_unit(env.build);
  random_timeout(env);

  // record of the first job held for good
  Job stuck = gemm_job(env, layout, 0x65000, {make_gemm(env, 16, 2 * unit, unit)});
  uint64_t orphan = env.slot_address(stuck.slot) + kRecordOffset;
  env.mem.hold_rules.push_back({true, orphan, orphan + 32, 4, 1});
  env.expect_orphans = true;
  size_t writes_mark = env.writes.size();
  uint32_t faults = env.read(kRegFaultCount);
  env.ring_doorbell();
  if (!run_until(env, [&] { return record_address(env, orphan, writes_mark) >= 0; }, 200000, "record address")) return;
  long orphan_index = record_address(env, orphan, writes_mark);
  uint32_t status = 0;
  if (!poll_status(env, kStatusBusy | kStatusHalted, kStatusHalted, 20000, "record time-out", status)) return;
  expect_entries(env, faults, {{kEvAxiTimeout, kUnitDma, orphan, true, 1, stuck.tag}}, "record time-out");
  env.run_model([&](unsigned slot) {
    JobScript script;
    script.record_error = slot == stuck.slot;
    return script;
  });
  env.report().check_eq(env.read(kRegLastStatus), kStatusEngineFault, "LAST_STATUS after the record time-out");
  env.report().check(env.model.halted(), "the model did not halt at the record time-out");
  check_counters(env);
  clear_fault_irq(env);
  if (!reset_halted(env, "engine reset after the record time-out")) return;

  // the next job runs to its END and its record waits
  Job waiting = gemm_job(env, layout, 0x65001, {make_gemm(env, 16, unit, 2 * unit)});
  uint64_t record = env.slot_address(waiting.slot) + kRecordOffset;
  uint64_t y = waiting.gemms[0].y_mem;
  uint64_t y_end = y + y_bytes(waiting.gemms[0]);
  size_t mark = env.writes.size();
  uint32_t done = env.read(kRegJobsDone);
  faults = env.read(kRegFaultCount);
  env.ring_doorbell();
  auto stored = [&] {
    for (size_t i = mark; i < env.writes.size(); ++i) {
      if (env.writes[i].id == 3 && env.writes[i].address >= y && env.writes[i].address < y_end) {
        return env.mem.outstanding() == 1;
      }
    }
    return false;
  };
  if (!run_until(env, stored, 200000, "output of the job behind the orphan")) return;
  env.idle(2000);
  if (!run_until(env, [&] { return env.mem.outstanding() == 1; }, 20000, "output writes answered")) return;
  status = env.read(kRegStatus);
  env.report().check(status == (kStatusSweepDone | kStatusBusy), "STATUS 0x%x while the record waits on the orphan", status);
  env.report().check_eq(env.read(kRegJobsDone), done, "JOBS_DONE while the record waits on the orphan");
  for (size_t i = orphan_index + 1; i < env.writes.size(); ++i) {
    env.report().check(env.writes[i].id != 4, "write address 0x%" PRIx64 " issued on ID 4 at cycle %" PRIu64 " beside the orphan",
                       env.writes[i].address, env.writes[i].cycle);
  }
  size_t before = env.results.size();
  env.run_model([&](unsigned slot) {
    JobScript script;
    script.record_withdrawn = slot == waiting.slot;
    return script;
  });
  if (!env.compare_memory("outputs of the job whose record waits")) return;

  // engine reset with the record still waiting
  size_t withdraw_mark = env.writes.size();
  env.write(kRegCtrl, kCtrlEnable | kCtrlEngineReset);
  if (!poll_status(env, kStatusResetting | kStatusBusy | kStatusHalted, 0, 20000,
                   "engine reset with a record waiting on the orphan", status)) {
    return;
  }
  env.report().check_eq(status, kStatusSweepDone, "STATUS after the record was withdrawn");
  env.report().check_eq(env.read(kRegLastStatus), kStatusEngineReset, "LAST_STATUS of the job whose record was withdrawn");
  env.report().check_eq(env.read(kRegLastTag), waiting.tag, "LAST_TAG of the job whose record was withdrawn");
  env.report().check_eq(env.read(kRegJobsDone), done + 1, "JOBS_DONE after the record was withdrawn");
  env.report().check_eq(env.read(kRegRingHead), (waiting.slot + 1) % env.ring_size(), "RING_HEAD after the record was withdrawn");
  env.report().check(env.results.size() == before + 1 && env.results.back().status == kStatusEngineReset &&
                         !env.results.back().record,
                     "the model did not retire the job ENGINE_RESET without a record");
  expect_entries(env, faults, {}, "record withdrawn by the engine reset");
  env.report().check(record_clear(env, record), "record bytes of the withdrawn job changed");
  env.report().check_eq(env.writes.size() - withdraw_mark, 0, "write addresses issued during the withdrawing engine reset");
  env.report().check_eq(env.mem.outstanding_writes(), 1, "orphaned record outstanding after the withdrawal");
  check_counters(env);
  check_still(env, "record withdrawn");

  run_after_orphan(env, layout, 0x65002);
}

// A descriptor read that never gets its data times out and halts the
// engine. After an engine reset the next job's descriptor read waits on the
// orphan's ID until an engine reset or ABORT withdraws it.
void fetch_orphan(Env& env, bool abort) {
  bring_up(env);
  Layout layout;
  const unsigned unit = gemm_unit(env.build);
  const char* what = abort ? "ABORT of a descriptor read waiting on the orphan"
                           : "engine reset of a descriptor read waiting on the orphan";
  random_timeout(env);

  // descriptor of the first job held for good
  Job stuck = queue_program(env, layout, abort ? 0x66100 : 0x66000, 8, {instr_end()});
  uint64_t orphan = env.slot_address(stuck.slot);
  env.mem.hold_rules.push_back({false, orphan, orphan + 32, 0, 1});
  env.expect_orphans = true;
  size_t held = env.mem.held_addresses.size();
  uint32_t faults = env.read(kRegFaultCount);
  env.ring_doorbell();
  if (!run_until(env, [&] { return env.mem.held_addresses.size() > held; }, 20000, "descriptor read")) return;
  size_t reads_mark = env.mem.read_addresses.size();
  uint32_t status = 0;
  if (!poll_status(env, kStatusBusy | kStatusHalted, kStatusHalted, 20000, "descriptor read time-out", status)) return;
  expect_entries(env, faults, {{kEvAxiTimeout, kUnitDma, orphan, false, 1, 0}}, "descriptor read time-out");
  run_model_with(env, stuck.slot, {0, kDescriptorFetch, kEvAxiTimeout, kUnitDma, orphan});
  env.report().check(env.results.back().status == kStatusEngineFault && env.model.halted(),
                     "the model did not retire the job ENGINE_FAULT and halt");
  check_counters(env);
  clear_fault_irq(env);
  if (!reset_halted(env, "engine reset after the descriptor read time-out")) return;

  // the next job's descriptor read waits
  Job waiting = gemm_job(env, layout, abort ? 0x66101 : 0x66001, {make_gemm(env, 16, 2 * unit, unit)});
  uint64_t record = env.slot_address(waiting.slot) + kRecordOffset;
  uint32_t head = env.read(kRegRingHead);
  uint32_t done = env.read(kRegJobsDone);
  faults = env.read(kRegFaultCount);
  size_t writes_mark = env.writes.size();
  env.ring_doorbell();
  env.idle(2000 + env.random().below(1000));
  status = env.read(kRegStatus);
  env.report().check(status == (kStatusSweepDone | kStatusBusy), "STATUS 0x%x while the descriptor read waits", status);
  env.report().check_eq(env.read(kRegRingHead), head, "RING_HEAD while the descriptor read waits");
  env.report().check_eq(env.read(kRegJobsDone), done, "JOBS_DONE while the descriptor read waits");
  env.report().check_eq(reads_on(env, 0, reads_mark), 0, "reads issued on ID 0 beside the orphan");
  expect_entries(env, faults, {}, "descriptor read waiting");

  env.write(kRegCtrl, kCtrlEnable | (abort ? kCtrlAbort : kCtrlEngineReset));
  if (!poll_status(env, kStatusResetting | kStatusBusy | kStatusHalted, 0, 20000, what, status)) return;
  env.report().check_eq(status, kStatusSweepDone, "STATUS after the descriptor read was withdrawn");
  env.report().check_eq(env.read(kRegLastStatus), abort ? kStatusAborted : kStatusEngineReset,
                        "LAST_STATUS of the job whose descriptor read was withdrawn");
  env.report().check_eq(env.read(kRegLastTag), 0, "LAST_TAG of the job whose descriptor never arrived");
  env.report().check_eq(env.read(kRegJobsDone), done + 1, "JOBS_DONE after the descriptor read was withdrawn");
  env.report().check_eq(env.read(kRegRingHead), (head + 1) % env.ring_size(), "RING_HEAD after the descriptor read was withdrawn");
  env.report().check_eq(reads_on(env, 0, reads_mark), 0, "reads issued on ID 0 beside the orphan");
  expect_entries(env, faults, {}, what);
  env.report().check_eq(env.mem.outstanding_reads(), 1, "orphaned descriptor read outstanding after the withdrawal");

  // the record of the aborted job only, with no tag
  std::vector<uint64_t> records;
  for (size_t i = writes_mark; i < env.writes.size(); ++i) {
    records.push_back(env.writes[i].address);
    env.report().check(env.writes[i].id == 4, "write address 0x%" PRIx64 " on ID %u for a job that never started",
                       env.writes[i].address, env.writes[i].id);
  }
  if (abort) {
    env.report().check(records.size() == 1 && records[0] == record, "%zu write addresses for the aborted job, expected its record",
                       records.size());
    env.report().check_eq(env.mem.memory.read32(record), 0x80000000u | kStatusAborted, "record word of the aborted job");
    env.report().check_eq(env.mem.memory.read32(record + 4), 0, "record tag of the aborted job");
  } else {
    env.report().check_eq(records.size(), 0, "write addresses for the job met by the engine reset");
    env.report().check(record_clear(env, record), "record bytes of the job met by the engine reset changed");
  }

  size_t before = env.results.size();
  env.run_model([&](unsigned slot) {
    JobScript script;
    if (slot == waiting.slot) {
      script.fetch_withdrawn = true;
      (abort ? script.abort_attempt : script.engine_reset_attempt) = 0;
    }
    return script;
  });
  env.report().check(env.results.size() == before + 1 && env.results.back().tag == 0,
                     "the model did not retire the withdrawn job with tag 0");
  check_counters(env);
  env.compare_memory(what);
  check_still(env, what);

  run_after_orphan(env, layout, abort ? 0x66102 : 0x66002);
}

void test_fetch_orphan_reset(Env& env) { fetch_orphan(env, false); }
void test_fetch_orphan_abort(Env& env) { fetch_orphan(env, true); }

// RING_SIZE written below the head

void test_ring_size_write(Env& env) {
  bring_up(env, 6);
  Layout layout;
  const unsigned unit = gemm_unit(env.build);
  uint32_t tag = 0x64000;
  std::vector<unsigned> sizes = {2, 3, 4, 5};
  for (size_t i = sizes.size() - 1; i > 0; --i) std::swap(sizes[i], sizes[env.random().below(static_cast<uint32_t>(i + 1))]);

  for (unsigned size : sizes) {
    if (!env.running()) return;
    env.write(kRegCtrl, 0);
    env.setup_ring(kRingBase, 6);
    for (unsigned job = 0; job < 5; ++job) {
      queue_program(env, layout, tag++, 8, {instr_end()});
      env.ring_doorbell();
      env.wait_idle(100000);
    }
    env.run_model();
    env.report().check_eq(env.read(kRegRingHead), 5, "RING_HEAD after five jobs");
    env.write(kRegCtrl, 0);
    env.report().check(!(env.read(kRegStatus) & kStatusBusy), "BUSY with ENABLE clear and the ring empty");

    // RING_HEAD read in the cycle after the write
    env.start_write(kRegRingSize, size, 0xf, 0);
    while (env.running() && !(env.lite_write_accept_cycle() && env.lite_write_data_cycle())) env.cycle();
    uint64_t written = std::max(env.lite_write_accept_cycle(), env.lite_write_data_cycle());
    env.start_read(kRegRingHead, 0);
    while (env.lite_busy() && env.running()) env.cycle();
    uint32_t head = env.last_read();
    env.report().check(env.lite_read_accept_cycle() == written + 1, "RING_HEAD read accepted at cycle %" PRIu64 ", not %" PRIu64,
                       env.lite_read_accept_cycle(), written + 1);
    uint32_t tail = env.read(kRegRingTail);
    std::printf("RING_SIZE %u written at head 5: RING_HEAD %u, RING_TAIL %u\n", size, head, tail);
    env.report().check(head == 0 && tail == 0, "RING_SIZE %u written at head 5: RING_HEAD %u, RING_TAIL %u, expected 0", size,
                       head, tail);
    env.report().check_eq(env.read(kRegRingSize), size, "RING_SIZE read back");
    if (!env.running()) return;

    // later jobs from slot 0, round the smaller ring
    size_t mark = env.mem.read_addresses.size();
    size_t before = env.results.size();
    env.setup_ring(kRingBase, size);
    std::vector<unsigned> expected;
    for (unsigned left = size + 1; left > 0;) {
      unsigned batch = std::min(left, size - 1);
      left -= batch;
      for (unsigned job = 0; job < batch; ++job) {
        expected.push_back(gemm_job(env, layout, tag++, {make_gemm(env, 8 + 8 * env.random().below(2), unit, unit)}).slot);
      }
      env.ring_doorbell();
      env.wait_idle(400000);
      env.run_model();
    }
    for (size_t i = before; i < env.results.size(); ++i) {
      env.report().check_eq(env.results[i].status, kStatusOk, "job after the RING_SIZE write");
    }
    std::string what = "ring of " + std::to_string(size);
    check_descriptor_reads(env, mark, expected, what.c_str());
    env.report().check_eq(env.read(kRegRingHead), 1, "RING_HEAD after wrapping the smaller ring");
    finish_checks(env);
  }
}

const CaseEntry kRingTailFetch("ring_tail_fetch", test_ring_tail_fetch);
const CaseEntry kRingTailRunning("ring_tail_running", test_ring_tail_running);
const CaseEntry kRingTailRetire("ring_tail_retire", test_ring_tail_retire);
const CaseEntry kRecordTimeout("record_timeout", test_record_timeout);
const CaseEntry kRecordTimeoutLate("record_timeout_late", test_record_timeout_late);
const CaseEntry kRecordTimeoutWready("record_timeout_wready", test_record_timeout_wready);
const CaseEntry kRingSizeWrite("ring_size_write", test_ring_size_write);
const CaseEntry kRecordOrphanReset("record_orphan_reset", test_record_orphan_reset);
const CaseEntry kFetchOrphanReset("fetch_orphan_reset", test_fetch_orphan_reset);
const CaseEntry kFetchOrphanAbort("fetch_orphan_abort", test_fetch_orphan_abort);

}  // namespace
}  // namespace smn
