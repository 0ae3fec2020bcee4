#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <iterator>
#include <string>
#include <utility>
#include <vector>

#include "smn_cases.h"
#include "smn_fault_env.h"
#include "smn_grants.h"
#include "smn_regs.h"

namespace smn {
namespace {

using namespace fault;

using Polls = std::vector<std::pair<uint64_t, uint32_t>>;

bool shows_done(uint32_t status) {
  return !(status & (kStatusResetting | kStatusHalted)) && (status & kStatusSweepDone);
}

uint64_t first_engine_reset(size_t mark) {
  const std::vector<GrantRecord>& grants = top_trace().grants;
  for (size_t i = mark; i < grants.size(); ++i) {
    if (grants[i].kind == kGrantState && engine_in_reset(grants[i].detail)) return grants[i].cycle;
  }
  return 0;
}

// Polls STATUS as fast as the port answers until the monitor shows the
// engine reset since mark and then the engine out of reset with its sweep
// done. Returns the next edge, the first at which a register access can see
// the end, or 0.
uint64_t wait_reset_end(Env& env, size_t mark, Polls& polls) {
  bool fell = false;
  bool polling = false;
  auto done = [&] {
    uint32_t state = top_trace().state;
    fell = fell || first_engine_reset(mark) != 0;
    bool end = fell && (state & kStateEngineRstN) && !(state & kStateResetting) && (state & kStateSweepDone);
    if (!env.lite_busy()) {
      if (polling) polls.push_back({env.lite_read_accept_cycle(), env.last_read()});
      polling = !end;
      if (polling) env.start_read(kRegStatus, 0);
    }
    return end;
  };
  uint64_t start = env.now();
  auto done_or_stuck = [&] { return done() || (!fell && env.now() - start > 20000); };
  if (!run_until(env, done_or_stuck, 200000, "the engine reset and its sweep") || !fell) {
    env.report().check(fell, "no engine reset within 20000 cycles of the request");
    uint32_t previous = ~0u;
    for (const auto& poll : polls) {
      if (poll.second != previous) std::printf("  STATUS 0x%x from cycle %" PRIu64 "\n", poll.second, poll.first);
      previous = poll.second;
    }
    return 0;
  }
  return env.now() + 1;
}

// every STATUS poll before the first cycle shows the reset under way, every one from it on shows it done
void check_polls(Env& env, const Polls& polls, uint64_t first, const char* what) {
  unsigned wrong = 0;
  for (const auto& poll : polls) {
    if (shows_done(poll.second) != (poll.first >= first) && wrong++ < 4) {
      std::printf("  %s: STATUS 0x%x read at cycle %" PRIu64 ", the reset ends for the port at %" PRIu64 "\n", what,
                  poll.second, poll.first, first);
    }
  }
  env.report().check(wrong == 0, "%s: %u STATUS reads disagree with the end of the reset at cycle %" PRIu64, what, wrong, first);
}

void finish_lite(Env& env) {
  while (env.lite_busy() && env.running()) env.cycle();
}

// a STATUS poll still in flight at the end of the reset is waited for and kept
void finish_polls(Env& env, Polls& polls) {
  if (!env.lite_busy()) return;
  finish_lite(env);
  polls.push_back({env.lite_read_accept_cycle(), env.last_read()});
}

// engine reset during a fetch

// A job whose descriptor (or mask) read is held in the memory is met by an
// engine reset. The read is answered a few hundred cycles later, during the
// reset's wait, with OKAY or SLVERR. An error there is a fault of the
// aborted work: logged secondary with its own code, no halt, no record.
// The job retires ENGINE_RESET with the tag of its descriptor, or zero when
// the descriptor never arrived without an error. The job queued behind it
// runs after the sweep and matches the model.
void test_engine_reset_fetch(Env& env) {
  bring_up(env);
  Layout layout;
  env.mem.log_beats(true);
  env.lite_gap = 0;
  const unsigned unit = gemm_unit(env.build);
  const struct {
    const char* name;
    bool mask;
    bool error;
  } rounds[] = {
      {"descriptor answered OKAY during the wait", false, false},
      {"descriptor answered SLVERR during the wait", false, true},
      {"mask answered SLVERR during the wait", true, true},
      {"mask answered OKAY during the wait", true, false},
  };
  uint32_t tag = 0x51000;
  gemm_job(env, layout, tag++, {make_gemm(env, 16, 2 * unit, 2 * unit)});
  env.ring_doorbell();
  env.wait_idle(400000);
  env.run_model();
  if (!grant_trace_on(env)) return;

  for (const auto& round : rounds) {
    if (!env.running()) return;
    Job victim = gemm_job(env, layout, tag++, {make_gemm(env, 16, 2 * unit, 2 * unit)});
    Job next = gemm_job(env, layout, tag++, {make_gemm(env, 24, 2 * unit, unit)});
    uint64_t slot = env.slot_address(victim.slot);
    uint64_t low = round.mask ? victim.mask : slot;
    uint64_t high = round.mask ? victim.mask + 64 : slot + 32;
    env.mem.hold_rules.push_back({false, low, high, 0, 1});
    if (round.error) env.mem.error_rules.push_back({false, low, high, 0, -1, 2, 1});
    size_t held = env.mem.held_addresses.size();
    size_t errors = env.mem.errors.size();
    size_t writes = env.writes.size();
    size_t mark = top_trace().grants.size();
    uint32_t faults = env.read(kRegFaultCount);
    uint32_t retired = env.read(kRegJobsDone);
    env.write(kRegIrqStatus, SMN_IRQ_DONE | SMN_IRQ_FAULT);
    env.ring_doorbell();
    if (!run_until(env, [&] { return env.mem.held_addresses.size() > held; }, 100000, "fetch held")) return;
    env.idle(10 + env.random().below(60));

    env.write(kRegCtrl, kCtrlEnable | kCtrlEngineReset);
    uint64_t requested = env.lite_write_accept_cycle();
    env.idle(250 + env.random().below(150));
    uint32_t status = env.read(kRegStatus);
    env.report().check((status & kStatusResetting) && (status & kStatusBusy), "%s: STATUS 0x%x while the fetch is held",
                       round.name, status);
    env.report().check_eq(env.read(kRegJobsDone), retired, "JOBS_DONE while the held fetch is out");
    env.report().check(first_engine_reset(mark) == 0, "%s: the engine was reset with the fetch still out", round.name);

    uint64_t released = env.now();
    env.mem.release_held();
    env.mem.hold_rules.clear();
    // transactions outstanding when the engine goes into reset
    unsigned at_reset = 0;
    bool fell = false;
    auto reset_ended = [&] {
      if (!fell && (engine_in_reset(top_trace().state) || first_engine_reset(mark))) {
        fell = true;
        at_reset = env.mem.outstanding();
      }
      if (env.lite_busy()) return false;
      status = env.last_read();
      if (fell && !(status & kStatusResetting)) return true;
      env.start_read(kRegStatus, 0);
      return false;
    };
    run_until(env, reset_ended, 100000, "the engine reset's end");
    uint64_t ended = env.now();
    env.mem.error_rules.clear();
    env.report().check(shows_done(status), "%s: STATUS 0x%x after the engine reset", round.name, status);

    // the held read came back during the wait, and the engine went into reset only after it
    std::vector<uint64_t> beats = env.mem.beat_cycles(low, high);
    uint64_t answered = beats.empty() ? 0 : beats.back();
    uint64_t in_reset = first_engine_reset(mark);
    std::printf("%s: engine reset written at %" PRIu64 ", fetch answered from %" PRIu64 " to %" PRIu64
                ", engine in reset at %" PRIu64 "\n",
                round.name, requested, released, answered, in_reset);
    env.report().check(beats.size() == (high - low) / kBeatBytes && answered > released,
                       "%s: %zu beats of the held read, the last at %" PRIu64, round.name, beats.size(), answered);
    env.report().check(in_reset > answered, "%s: engine in reset at %" PRIu64 ", before the held read ended at %" PRIu64,
                       round.name, in_reset, answered);
    if (round.error) {
      env.report().check(env.mem.errors.size() == errors + 1, "%s: %zu error responses given", round.name,
                         env.mem.errors.size() - errors);
    }

    // the job never started, and nothing of it was written
    std::vector<uint64_t> started = env.mem.beat_cycles(victim.prog, victim.prog_end());
    if (round.mask) {
      const PlacedGemm& placed = victim.gemms[0];
      uint64_t x = instr_memory(victim.program[0]);
      started = env.mem.beat_cycles(x, x + static_cast<uint64_t>(victim.seq) * placed.fields.x_pitch);
      std::vector<uint64_t> weights = env.mem.beat_cycles(placed.weight_addr, placed.weight_addr + placed.weight_bytes);
      started.insert(started.end(), weights.begin(), weights.end());
    } else {
      std::vector<uint64_t> mask = env.mem.beat_cycles(victim.mask, victim.mask + 64);
      started.insert(started.end(), mask.begin(), mask.end());
    }
    env.report().check(started.empty(), "%s: %zu beats read for a job met by the engine reset in its fetch", round.name,
                       started.size());
    for (size_t i = writes; i < env.writes.size(); ++i) {
      env.report().check(env.writes[i].cycle > ended,
                         "%s: write address 0x%" PRIx64 " on ID %u at cycle %" PRIu64 " before the engine reset ended",
                         round.name, env.writes[i].address, env.writes[i].id, env.writes[i].cycle);
    }
    env.report().check(fell && at_reset == 0, "%s: %u AXI transactions outstanding when the engine went into reset", round.name,
                       at_reset);

    // retirement: ENGINE_RESET, no first fault, the descriptor's tag only if it arrived without an error
    uint32_t want_tag = round.error && !round.mask ? 0 : victim.tag;
    env.report().check_eq(env.read(kRegLastStatus), kStatusEngineReset, "LAST_STATUS of the job met in its fetch");
    env.report().check_eq(env.read(kRegLastTag), want_tag, "LAST_TAG of the job met in its fetch");
    env.report().check_eq(env.read(kRegJobsDone), retired + 1, "JOBS_DONE after the engine reset");
    env.report().check_eq(env.read(kRegRingHead), next.slot, "RING_HEAD after the engine reset");
    uint32_t irq = env.read(kRegIrqStatus);
    if (round.error) {
      expect_entries(env, faults, {{kEvRdSlverr, kUnitDma, low, true, 1, want_tag}}, round.name);
      env.report().check(irq & SMN_IRQ_FAULT, "%s: IRQ_STATUS 0x%x without FAULT after a logged fault", round.name, irq);
    } else {
      expect_entries(env, faults, {}, round.name);
      env.report().check(!(irq & SMN_IRQ_FAULT), "%s: IRQ_STATUS 0x%x with FAULT and no fault logged", round.name, irq);
    }

    env.wait_idle(400000);
    size_t first = env.results.size();
    env.run_model([&](unsigned job_slot) {
      JobScript script;
      if (job_slot == victim.slot) {
        script.engine_reset_attempt = 0;
        if (round.error && !round.mask) script.injections.push_back({0, kDescriptorFetch, kEvRdSlverr, kUnitDma, low});
      }
      return script;
    });
    if (env.report().check(env.results.size() == first + 2, "%s: the model ran %zu jobs", round.name,
                           env.results.size() - first)) {
      env.report().check_eq(env.results[first].status, kStatusEngineReset, "model status of the job met in its fetch");
      env.report().check_eq(env.results[first].tag, want_tag, "model tag of the job met in its fetch");
      env.report().check_eq(env.results[first + 1].status, kStatusOk, "status of the job after the engine reset");
    }
    for (size_t i = writes; i < env.writes.size(); ++i) {
      env.report().check(env.writes[i].address != slot + kRecordOffset,
                         "%s: record written at cycle %" PRIu64 " for the job met by the engine reset",
                         round.name, env.writes[i].cycle);
    }
    env.compare_memory(round.name);
    check_counters(env);
    env.check_quiet();
  }
  finish_checks(env);
  check_windows(env, kRecoveryBound);
}

// weight faults in the last block of a sub-stage

// A GEMM of eight weight blocks, three a sub-stage, gets a CRC or tag
// mismatch in the last block of its second sub-stage or in its very last
// block. The bursts of that block and of a LOAD placed after the GEMM are
// held until the tile loader is at work, so that the block's payload goes
// to the scratchpad beside the array's traffic and the LOAD's writes. The
// fault must be logged with the DMA and the block's address within the
// bound of the block's last beat, the port must be quiet within the bound
// of the log entry, and the retry and the next job must match the model.
// A round in which no weight write waits for its acknowledgement at the
// block's last beat did not test what it is meant to, and fails.
void weight_last_block(Env& env, bool tag_fault) {
  bring_up(env);
  Layout layout;
  if (!grant_trace_on(env)) return;
  env.mem.log_beats(true);
  // held bursts wait for the tile loader, well past the default time-out
  env.write(kRegAxiTimeout, 100000);
  const unsigned unit = gemm_unit(env.build);
  const unsigned k = 4 * unit;
  const unsigned per_stage = 3;
  const unsigned per_unit = unit / env.build.num_pe;
  const unsigned blocks = (8 + per_unit - 1) / per_unit * per_unit;
  const unsigned targets[] = {2 * per_stage - 1, blocks - 1};
  const uint8_t code = tag_fault ? kEvTagMismatch : kEvCrcMismatch;
  const char* name = tag_fault ? "TAG_MISMATCH" : "CRC_MISMATCH";
  const uint64_t size = block_bytes(env.build, k);
  const uint32_t copy_spad = 0x80000;
  // 16 bursts, so that the held copy leaves the DMA room for the weight reads
  const unsigned copy_rows = 8, copy_row_bytes = 512;
  uint32_t tag = tag_fault ? 0x53000 : 0x54000;
  unsigned rounds_buffered = 0;

  for (unsigned round = 0; round < 4 && env.running(); ++round) {
    unsigned target = targets[round % 2];
    env.mem.settings = MemSettings();
    if (round >= 2) {
      env.mem.settings.read_latency_min = 4;
      env.mem.settings.read_latency_max = 12;
      env.mem.settings.ar_stall = env.mem.settings.r_gap = 0;
    }

    GemmCase c = make_gemm(env, 64, k, blocks * env.build.num_pe, per_stage);
    std::vector<Instr> program;
    PlacedGemm placed = place_gemm(env.build, env.both, layout.inputs, layout.weights, layout.outputs, c, kSpadActBase, program);
    std::vector<uint8_t> bytes(static_cast<size_t>(copy_rows) * copy_row_bytes);
    for (auto& byte : bytes) byte = static_cast<uint8_t>(env.random().below(256));
    uint64_t source = layout.inputs.take(bytes.size());
    uint64_t copy = layout.outputs.take(bytes.size());
    env.poke(source, bytes.data(), bytes.size());
    // LOAD X, GEMM, then the copy ahead of the STORE of Y, which waits for the GEMM
    program.insert(program.begin() + 2, {instr_load(source, copy_spad, copy_row_bytes, copy_rows, copy_row_bytes, copy_row_bytes),
                                         instr_store(copy, copy_spad, copy_row_bytes, copy_rows, copy_row_bytes,
                                                     copy_row_bytes)});
    program.push_back(instr_end());
    Job job = queue_program(env, layout, tag++, c.seq, program);
    job.gemms.push_back(placed);
    gemm_job(env, layout, tag++, {make_gemm(env, 16, 2 * unit, unit)});

    uint64_t block = placed.weight_addr + size * target;
    uint64_t corrupt = 0;
    uint8_t flip = static_cast<uint8_t>(1u << env.random().below(8));
    const char* field = "payload";
    if (!tag_fault) {
      corrupt = block + 32 + env.random().below(static_cast<uint32_t>(size - 32));
    } else if (round == 0) {
      corrupt = block + 4 + env.random().below(2);
      field = "block index";
    } else if (round == 1 || round == 3) {
      corrupt = block + 6 + env.random().below(2);
      field = "weight tag";
    } else {
      corrupt = block + env.random().below(2);
      field = "length";
    }
    uint8_t clean = env.mem.memory.read8(corrupt);
    env.mem.memory.write8(corrupt, clean ^ flip);
    env.mem.hold_rules.push_back({false, block, placed.weight_addr + placed.weight_bytes, 2, -1});
    env.mem.hold_rules.push_back({false, source, source + bytes.size(), 1, -1});

    size_t mark = top_trace().grants.size();
    size_t windows = env.fault_windows.size();
    uint32_t faults = env.read(kRegFaultCount);
    env.ring_doorbell();

    // the blocks ahead of the target in, bar the burst it shares with them, and the tile loader at work
    uint64_t ahead = block - 8 * kBeatBytes;
    uint64_t ahead_beats = (ahead - placed.weight_addr) / kBeatBytes;
    size_t scanned = mark;
    uint64_t last_tile = 0;
    auto ready = [&] {
      const std::vector<GrantRecord>& grants = top_trace().grants;
      for (; scanned < grants.size(); ++scanned) {
        if (grants[scanned].kind == kGrantRequest && grants[scanned].port == kPortTld) last_tile = grants[scanned].cycle;
      }
      return last_tile && last_tile + 4 > env.now() && env.mem.beat_cycles(placed.weight_addr, ahead).size() >= ahead_beats;
    };
    if (!run_until(env, ready, 400000, "the tile loader at work with the blocks ahead of the target in")) {
      std::printf("  last tile read at %" PRIu64 ", %zu of %" PRIu64 " beats ahead of the target in, %u reads outstanding\n",
                  last_tile, env.mem.beat_cycles(placed.weight_addr, ahead).size(), ahead_beats, env.mem.outstanding_reads());
      return;
    }
    uint64_t released = env.now();
    env.mem.hold_rules.clear();
    env.mem.release_held();
    if (!run_until(env, [&] { return env.fault_windows.size() > windows; }, 100000, "weight fault posted")) return;
    uint64_t posted = env.fault_windows[windows].posted;
    env.mem.memory.write8(corrupt, clean);
    env.wait_idle(600000);

    // the fault against the block's beats
    std::vector<uint64_t> beats = env.mem.beat_cycles(block, block + size);
    uint64_t header = 0, last = 0;
    for (uint64_t beat : beats) {
      if (beat > posted) continue;
      if (!header) header = beat;
      last = std::max(last, beat);
    }
    std::printf("round %u: %s in the %s of block %u of %u (%u a sub-stage) at 0x%" PRIx64 ", released at %" PRIu64
                ", header at %" PRIu64 ", last beat at %" PRIu64 ", posted at %" PRIu64 "\n",
                round, name, field, target, blocks, per_stage, block, released, header, last, posted);
    env.report().check(last != 0 && posted - last <= kRecoveryBound,
                       "round %u: %s posted at %" PRIu64 ", the block's last beat before it at %" PRIu64, round, name, posted,
                       last);
    if (!tag_fault) {
      env.report().check(beats.size() >= size / kBeatBytes && beats[size / kBeatBytes - 1] < posted,
                         "round %u: CRC fault posted at %" PRIu64 " before the block's last beat", round, posted);
    }
    std::string what = std::string(name) + " round " + std::to_string(round);
    expect_entries(env, faults, {{code, kUnitDma, block, false, 1, job.tag}}, what.c_str());

    // the DMA's scratchpad writes, each with its acknowledgement, and the ports busy before the block's last beat
    const std::vector<GrantRecord>& grants = top_trace().grants;
    std::deque<size_t> open;
    std::vector<std::pair<GrantRecord, uint64_t>> dma_writes;
    std::vector<uint64_t> served(kPorts, 0);
    for (size_t i = mark; i < grants.size(); ++i) {
      const GrantRecord& record = grants[i];
      if (record.kind == kGrantRequest && record.cycle <= last && record.cycle + 16 > last) served[record.port] = 1;
      if (record.port != kPortDmaw) continue;
      if (record.kind == kGrantRequest) {
        open.push_back(dma_writes.size());
        dma_writes.push_back({record, kNever});
      }
      if (record.kind != kGrantWack || open.empty()) continue;
      dma_writes[open.front()].second = record.cycle;
      open.pop_front();
    }
    unsigned weight_waiting = 0, weight_posted = 0, copy_waiting = 0, weight_after = 0;
    uint64_t last_weight = 0, last_weight_ack = 0;
    for (const auto& write : dma_writes) {
      bool weight = write.first.address < kSpadActBase;
      bool waiting = write.first.cycle <= last && write.second > last;
      if (weight && write.first.cycle <= posted) {
        last_weight = write.first.cycle;
        last_weight_ack = write.second;
      }
      weight_waiting += weight && waiting;
      weight_posted += weight && write.first.cycle <= posted && write.second > posted;
      weight_after += weight && write.first.cycle > last && write.first.cycle <= posted;
      copy_waiting += !weight && waiting;
    }
    std::string names;
    for (unsigned port = 0; port < kPorts; ++port) {
      if (served[port]) names += std::string(" ") + kPortNames[port];
    }
    std::printf("round %u: at the block's last beat %u weight writes and %u other DMA writes waited for their "
                "acknowledgement, %u weight writes were accepted after it and before the fault, %u waited at the fault; "
                "the last weight write before the fault was accepted at %" PRIu64 " and acknowledged at %" PRIu64
                "; ports served in the 16 cycles before:%s\n",
                round, weight_waiting, copy_waiting, weight_after, weight_posted, last_weight, last_weight_ack, names.c_str());
    rounds_buffered += weight_waiting > 0;

    size_t first = env.results.size();
    run_model_with(env, job.slot, {0, index_of(job, kOpGemm), code, kUnitDma, block});
    if (env.report().check(env.results.size() == first + 2, "round %u: the model ran %zu jobs", round,
                           env.results.size() - first)) {
      env.report().check_eq(env.results[first].status, kStatusOk, "status of the retried job");
      env.report().check_eq(env.results[first].retries, 1, "retries of the job with the bad block");
      env.report().check_eq(env.results[first + 1].status, kStatusOk, "status of the job after it");
    }
    env.compare_memory(what.c_str());
    check_counters(env);
    env.check_quiet();
    clear_fault_irq(env);
  }
  std::printf("%u of 4 rounds had weight writes waiting in the scratchpad at the block's last beat\n", rounds_buffered);
  env.report().check(rounds_buffered == 4, "only %u of 4 rounds had weight writes waiting at the block's last beat",
                     rounds_buffered);
  finish_checks(env);
  check_windows(env, kRecoveryBound);
}

void test_crc_last_block(Env& env) { weight_last_block(env, false); }
void test_tag_last_block(Env& env) { weight_last_block(env, true); }

// the first cycle after an engine reset

// Two engine resets with no job, the second written in the first cycle in
// which STATUS shows the first done, and a doorbell with a STATUS read in
// the first cycle after the second. Then an engine reset of a halted engine
// with an orphaned read, whose response is presented in the first cycle
// after the reset beside a doorbell: it is accepted there and dropped, no
// new read goes out on its ID before its last beat, and the job matches the
// model.
void test_engine_reset_first_cycle(Env& env) {
  bring_up(env);
  Layout layout;
  env.mem.log_beats(true);
  env.lite_gap = 0;
  const unsigned unit = gemm_unit(env.build);
  gemm_job(env, layout, 0x55000, {make_gemm(env, 32, 2 * unit, 2 * unit)});
  env.ring_doorbell();
  env.wait_idle(400000);
  env.run_model();
  if (!grant_trace_on(env)) return;
  uint32_t faults = env.read(kRegFaultCount);

  // the first job's scratchpad is stored by the next one, which must find it swept
  uint64_t swept = layout.outputs.take(1024);
  queue_program(env, layout, 0x55001, 16, {instr_store(swept, kSpadActBase, 512, 2, 512, 512), instr_end()});
  gemm_job(env, layout, 0x55002, {make_gemm(env, 24, 2 * unit, 2 * unit)});

  size_t mark = top_trace().grants.size();
  env.start_write(kRegCtrl, kCtrlEnable | kCtrlEngineReset, 0xf, 0);
  env.model.engine_reset();
  Polls polls;
  uint64_t first = wait_reset_end(env, mark, polls);
  if (!first) return;
  bool read_first = !env.lite_busy();
  if (read_first) env.start_read(kRegStatus, 0);
  env.start_write(kRegCtrl, kCtrlEnable | kCtrlEngineReset, 0xf, 0);
  size_t second_mark = top_trace().grants.size();
  finish_lite(env);
  env.report().check(env.lite_write_accept_cycle() == first,
                     "second engine reset accepted at %" PRIu64 ", not in the first cycle %" PRIu64,
                     env.lite_write_accept_cycle(), first);
  if (read_first) {
    env.report().check(env.lite_read_accept_cycle() == first, "STATUS read accepted at %" PRIu64 ", not %" PRIu64,
                       env.lite_read_accept_cycle(), first);
  }
  polls.push_back({env.lite_read_accept_cycle(), env.last_read()});
  check_polls(env, polls, first, "idle engine reset");
  uint32_t status = env.read(kRegStatus);
  env.report().check(status & kStatusResetting,
                     "engine reset written in the first cycle after the last one was ignored (STATUS 0x%x)",
                     status);
  env.report().check(first_state_cycle(second_mark, kStateResetRequest, true) != 0 && first_engine_reset(second_mark) != 0,
                     "no second engine reset in the trace");
  env.model.engine_reset();

  polls.clear();
  uint64_t second = wait_reset_end(env, second_mark, polls);
  if (!second) return;
  read_first = !env.lite_busy();
  if (read_first) env.start_read(kRegStatus, 0);
  env.start_write(kRegRingTail, env.tail(), 0xf, 0);
  env.model.set_tail(env.tail());
  finish_lite(env);
  env.report().check(env.lite_write_accept_cycle() == second, "doorbell accepted at %" PRIu64 ", not in the first cycle %" PRIu64,
                     env.lite_write_accept_cycle(), second);
  if (read_first) {
    env.report().check(env.lite_read_accept_cycle() == second, "STATUS read accepted at %" PRIu64 ", not %" PRIu64,
                       env.lite_read_accept_cycle(), second);
  }
  polls.push_back({env.lite_read_accept_cycle(), env.last_read()});
  check_polls(env, polls, second, "engine reset written in the first cycle");
  env.wait_idle(400000);
  size_t before = env.results.size();
  env.run_model();
  for (size_t i = before; i < env.results.size(); ++i) env.report().check_eq(env.results[i].status, kStatusOk,
                                                                             "job after the idle engine resets");
  env.report().check_eq(env.results.size() - before, 2, "jobs after the idle engine resets");
  env.report().check_eq(env.read(kRegFaultCount), faults, "FAULT_COUNT after engine resets alone");
  env.compare_memory("after the idle engine resets");
  check_counters(env);

  // an orphaned read, answered in the first cycle after the engine reset
  env.write(kRegAxiTimeout, 300);
  Job stuck = gemm_job(env, layout, 0x55003, {make_gemm(env, 16, 2 * unit, 2 * unit)});
  uint64_t x = instr_memory(stuck.program[0]);
  uint64_t x_end = x + static_cast<uint64_t>(stuck.seq) * stuck.gemms[0].fields.x_pitch;
  size_t held = env.mem.held_addresses.size();
  env.mem.hold_rules.push_back({false, x, x + 64, 1, 1});
  env.expect_orphans = true;
  env.ring_doorbell();
  uint64_t start = env.now();
  status = 0;
  while (env.running() && (status & (kStatusHalted | kStatusBusy)) != kStatusHalted && env.now() - start < 100000) {
    env.idle(32);
    status = env.read(kRegStatus);
  }
  if (!env.report().check(env.mem.held_addresses.size() == held + 1 && (status & kStatusHalted),
                          "one read held until its time-out: STATUS 0x%x, %zu held", status,
                          env.mem.held_addresses.size() - held)) {
    return;
  }
  uint64_t orphan = env.mem.held_addresses.back();
  run_model_with(env, stuck.slot, {0, index_of(stuck, kOpLoad), kEvAxiTimeout, kUnitDma, orphan});
  env.report().check_eq(env.results.back().status, kStatusEngineFault, "job with the timed-out read");
  clear_fault_irq(env);

  gemm_job(env, layout, 0x55004, {make_gemm(env, 24, 2 * unit, 2 * unit)});
  env.mem.settings.r_gap = 0;
  faults = env.read(kRegFaultCount);
  unsigned orphans = env.mem.outstanding_reads();
  size_t third_mark = top_trace().grants.size();
  env.start_write(kRegCtrl, kCtrlEnable | kCtrlEngineReset, 0xf, 0);
  env.model.engine_reset();
  polls.clear();
  uint64_t third = wait_reset_end(env, third_mark, polls);
  if (!third) return;
  env.report().check_eq(env.mem.outstanding_reads(), orphans, "orphaned reads at the end of the engine reset");
  env.mem.release_held();
  env.mem.hold_rules.clear();
  read_first = !env.lite_busy();
  if (read_first) env.start_read(kRegStatus, 0);
  env.start_write(kRegRingTail, env.tail(), 0xf, 0);
  env.model.set_tail(env.tail());
  finish_lite(env);
  std::vector<uint64_t> beats = env.mem.beat_cycles(orphan, orphan + kBeatBytes);
  env.report().check(!beats.empty() && beats.front() == third,
                     "orphaned read's first beat taken at %" PRIu64 ", presented in the first cycle %" PRIu64,
                     beats.empty() ? 0 : beats.front(), third);
  env.report().check(env.lite_write_accept_cycle() == third, "doorbell beside the orphan accepted at %" PRIu64 ", not %" PRIu64,
                     env.lite_write_accept_cycle(), third);
  polls.push_back({env.lite_read_accept_cycle(), env.last_read()});
  check_polls(env, polls, third, "engine reset of a halted engine with an orphan");
  if (run_until(env, [&] { return env.mem.outstanding_reads() == 0 || env.now() > third + 2000; }, 4000, "orphans answered")) {
    env.expect_orphans = env.mem.outstanding() != 0;
  }
  uint64_t orphans_done = env.mem.last_beat_cycle(x, x_end);
  for (const ReadAddress& read : env.mem.read_addresses) {
    if (read.id != 1 || read.cycle < third) continue;
    env.report().check(read.cycle > orphans_done,
                       "read of 0x%" PRIx64 " on ID 1 at cycle %" PRIu64 ", the orphans ended at %" PRIu64,
                       read.address, read.cycle, orphans_done);
  }
  std::printf("%u orphaned reads answered from cycle %" PRIu64 " to %" PRIu64
              ", the first cycle after the engine reset is %" PRIu64 "\n",
              orphans, beats.empty() ? 0 : beats.front(), orphans_done, third);
  env.wait_idle(400000);
  env.report().check_eq(env.read(kRegFaultCount), faults, "FAULT_COUNT after the orphan's late response");
  env.run_model();
  env.report().check_eq(env.results.back().status, kStatusOk, "job after the orphan's engine reset");
  finish_checks(env);
}

// jobs in the ring around an engine reset

// descriptor reads of a slot accepted from a cycle on
unsigned slot_reads(Env& env, uint64_t slot, uint64_t from, uint64_t to = kNever) {
  unsigned reads = 0;
  for (const ReadAddress& read : env.mem.read_addresses) {
    reads += read.id == 0 && read.address == slot && read.cycle >= from && read.cycle < to;
  }
  return reads;
}

// Jobs that are in the ring but not active when an engine reset takes
// effect stay there and run after the sweep: with ENABLE set by the reset's
// own CTRL write, and with a doorbell written right after the reset. Then a
// doorbell followed by the reset a few cycles later, at several distances:
// the first job is retired by the reset exactly when its descriptor read
// went out before the reset ended, at most one job is retired, and every
// job that runs matches the model.
void test_engine_reset_queued(Env& env) {
  bring_up(env);
  Layout layout;
  env.mem.log_beats(true);
  env.lite_gap = 0;
  const unsigned unit = gemm_unit(env.build);
  gemm_job(env, layout, 0x57000, {make_gemm(env, 16, 2 * unit, 2 * unit)});
  env.ring_doorbell();
  env.wait_idle(400000);
  env.run_model();
  if (!grant_trace_on(env)) return;
  uint32_t tag = 0x57001;

  // enabled by the reset's own write
  env.write(kRegCtrl, 0);
  Job held_back = gemm_job(env, layout, tag++, {make_gemm(env, 16, 2 * unit, 2 * unit)});
  gemm_job(env, layout, tag++, {make_gemm(env, 24, 2 * unit, unit)});
  env.ring_doorbell();
  env.idle(200);
  uint32_t retired = env.read(kRegJobsDone);
  uint32_t last_status = env.read(kRegLastStatus);
  env.report().check_eq(slot_reads(env, env.slot_address(held_back.slot), 0), 0, "descriptor reads with ENABLE clear");
  size_t mark = top_trace().grants.size();
  env.start_write(kRegCtrl, kCtrlEnable | kCtrlEngineReset, 0xf, 0);
  finish_lite(env);
  uint64_t written = env.lite_write_accept_cycle();
  env.model.engine_reset();
  Polls polls;
  uint64_t end = wait_reset_end(env, mark, polls);
  if (!end) return;
  finish_polls(env, polls);
  check_polls(env, polls, end, "engine reset that sets ENABLE");
  env.report().check_eq(slot_reads(env, env.slot_address(held_back.slot), written, end), 0,
                        "descriptor reads during the engine reset that sets ENABLE");
  uint32_t done = env.read(kRegJobsDone) - retired;
  uint32_t status = env.read(kRegLastStatus);
  env.report().check_eq(done, 0, "jobs retired by the engine reset that sets ENABLE");
  env.report().check_eq(status, last_status, "LAST_STATUS after the engine reset that sets ENABLE");
  // a job wrongly retired by the reset is run so in the model too, so that later rounds compare on their own
  bool taken = done == 1 && status == kStatusEngineReset;
  env.wait_idle(400000);
  size_t first = env.results.size();
  env.run_model([&](unsigned job_slot) {
    JobScript script;
    if (taken && job_slot == held_back.slot) script.engine_reset_attempt = 0;
    return script;
  });
  for (size_t i = first; i < env.results.size(); ++i) env.report().check_eq(env.results[i].status, kStatusOk,
                                                                            "job held back by ENABLE");
  env.report().check_eq(env.results.size() - first, 2, "jobs run after the engine reset that sets ENABLE");
  env.compare_memory("engine reset that sets ENABLE");
  check_counters(env);

  // a doorbell right behind the reset
  Job behind = gemm_job(env, layout, tag++, {make_gemm(env, 16, 2 * unit, 2 * unit)});
  retired = env.read(kRegJobsDone);
  mark = top_trace().grants.size();
  env.start_write(kRegCtrl, kCtrlEnable | kCtrlEngineReset, 0xf, 0);
  finish_lite(env);
  written = env.lite_write_accept_cycle();
  env.start_write(kRegRingTail, env.tail(), 0xf, 0);
  env.model.set_tail(env.tail());
  finish_lite(env);
  std::printf("doorbell accepted %" PRIu64 " cycles after the engine reset\n", env.lite_write_accept_cycle() - written);
  env.model.engine_reset();
  polls.clear();
  end = wait_reset_end(env, mark, polls);
  if (!end) return;
  finish_polls(env, polls);
  check_polls(env, polls, end, "engine reset with a doorbell behind it");
  env.report().check_eq(slot_reads(env, env.slot_address(behind.slot), written, end), 0,
                        "descriptor reads during the engine reset with a doorbell behind it");
  env.report().check_eq(env.read(kRegJobsDone), retired, "JOBS_DONE after the engine reset with a doorbell behind it");
  env.wait_idle(400000);
  first = env.results.size();
  env.run_model();
  env.report().check(env.results.size() == first + 1 && env.results.back().status == kStatusOk,
                     "the job rung in behind the engine reset did not run once with OK");
  env.compare_memory("doorbell behind the engine reset");
  check_counters(env);

  // a doorbell, then the reset a few cycles later
  const unsigned distances[] = {0, 1, 2, 3, 5, 8, 13, 30};
  unsigned met = 0;
  for (unsigned distance : distances) {
    if (!env.running()) return;
    Job victim = gemm_job(env, layout, tag++, {make_gemm(env, 16, 2 * unit, 2 * unit)});
    gemm_job(env, layout, tag++, {make_gemm(env, 24, 2 * unit, unit)});
    uint64_t slot = env.slot_address(victim.slot);
    retired = env.read(kRegJobsDone);
    size_t writes = env.writes.size();
    env.start_write(kRegRingTail, env.tail(), 0xf, 0);
    env.model.set_tail(env.tail());
    finish_lite(env);
    uint64_t rung = env.lite_write_accept_cycle();
    while (env.running() && env.now() + 1 < rung + distance) env.cycle();
    mark = top_trace().grants.size();
    env.start_write(kRegCtrl, kCtrlEnable | kCtrlEngineReset, 0xf, 0);
    finish_lite(env);
    written = env.lite_write_accept_cycle();
    env.model.engine_reset();
    polls.clear();
    end = wait_reset_end(env, mark, polls);
    if (!end) return;
    finish_polls(env, polls);
    check_polls(env, polls, end, "engine reset behind a doorbell");
    bool fetched = slot_reads(env, slot, rung, end) != 0;
    done = env.read(kRegJobsDone) - retired;
    status = env.read(kRegLastStatus);
    bool reset_retired = done == 1 && status == kStatusEngineReset;
    std::printf("engine reset %" PRIu64 " cycles after the doorbell: descriptor %s before the reset ended, %u jobs retired, "
                "LAST_STATUS 0x%x\n",
                written - rung, fetched ? "read" : "not read", done, status);
    env.report().check(done <= 1, "%u jobs retired by one engine reset", done);
    env.report().check(fetched == reset_retired,
                       "engine reset %" PRIu64 " cycles after the doorbell: descriptor %s before the reset ended, "
                       "but LAST_STATUS 0x%x and %u jobs retired",
                       written - rung, fetched ? "read" : "not read", status, done);
    if (reset_retired) {
      ++met;
      env.report().check_eq(env.read(kRegLastTag), victim.tag, "LAST_TAG of the job retired by the engine reset");
      for (size_t i = writes; i < env.writes.size(); ++i) {
        env.report().check(env.writes[i].cycle > end,
                           "write address 0x%" PRIx64 " at cycle %" PRIu64 " before the engine reset ended",
                           env.writes[i].address, env.writes[i].cycle);
      }
    }
    env.wait_idle(400000);
    first = env.results.size();
    env.run_model([&](unsigned job_slot) {
      JobScript script;
      if (reset_retired && job_slot == victim.slot) script.engine_reset_attempt = 0;
      return script;
    });
    if (env.report().check(env.results.size() == first + 2, "the model ran %zu jobs", env.results.size() - first)) {
      env.report().check_eq(env.results[first].status, reset_retired ? kStatusEngineReset : kStatusOk, "status of the rung job");
      env.report().check_eq(env.results[first + 1].status, kStatusOk, "status of the job behind it");
    }
    env.compare_memory("engine reset behind a doorbell");
    check_counters(env);
  }
  std::printf("%u of %zu engine resets behind a doorbell retired its job\n", met, std::size(distances));
  finish_checks(env);
}

// one-cycle rst_n

const struct {
  uint32_t address;
  uint32_t value;
  const char* name;
} kResetValues[] = {
    {kRegId, SMN_ID_VALUE, "ID"},
    {kRegCtrl, 0, "CTRL"},
    {kRegRingBaseLo, 0, "RING_BASE_LO"},
    {kRegRingBaseHi, 0, "RING_BASE_HI"},
    {kRegRingHead, 0, "RING_HEAD"},
    {kRegRingTail, 0, "RING_TAIL"},
    {kRegRetryLimit, 2, "RETRY_LIMIT"},
    {kRegWatchdog, 0, "WATCHDOG"},
    {kRegAxiTimeout, 4096, "AXI_TIMEOUT"},
    {kRegIrqStatus, 0, "IRQ_STATUS"},
    {kRegIrqEnable, 0, "IRQ_ENABLE"},
    {kRegCoalCount, 1, "COAL_COUNT"},
    {kRegCoalTimeout, 0, "COAL_TIMEOUT"},
    {kRegLastStatus, 0, "LAST_STATUS"},
    {kRegLastTag, 0, "LAST_TAG"},
    {kRegJobsDone, 0, "JOBS_DONE"},
    {kRegSatTotal, 0, "SAT_TOTAL"},
    {kRegEccCorr, 0, "ECC_CORR"},
    {kRegEccAddr, 0, "ECC_ADDR"},
    {kRegArrayBusy, 0, "ARRAY_BUSY"},
    {kRegGemmCycles, 0, "GEMM_CYCLES"},
    {kRegJobCycles, 0, "JOB_CYCLES"},
    {kRegFaultCount, 0, "FAULT_COUNT"},
    {kRegFaultSel, 0, "FAULT_SEL"},
    {kRegFaultInfo, 0, "FAULT_INFO"},
    {kRegFaultAddrLo, 0, "FAULT_ADDR_LO"},
    {kRegFaultAddrHi, 0, "FAULT_ADDR_HI"},
    {kRegFaultJob, 0, "FAULT_JOB"},
    {kRegFaultAck, 0, "FAULT_ACK"},
    {kRegFaultLost, 0, "FAULT_LOST"},
    {kRegFaultDropped, 0, "FAULT_DROPPED"},
};

// rst_n low for exactly one edge, with a register read and write in flight
void pulse_rst_n_once(Env& env, const char* what) {
  Vsmn_npu_top* dut = env.dut();
  env.start_write(kRegWatchdog, 0x1234, 0xf, 0);
  env.start_read(kRegRingHead, 0);
  env.cycle();
  dut->rst_n = 0;
  dut->eval();
  std::string active = active_pins(dut, false);
  env.report().check(active.empty(), "%s:%s high in the cycle rst_n falls", what, active.c_str());
  // +reset_assert_off=1 is for triage of checkers that fire on the reset, up to the first cycle after it
  if (plusarg_u64(env.context(), "reset_assert_off", 0)) env.context()->assertOn(false);
  env.mem.in_reset = true;
  // +rst_n_cycles=N lengthens the pulse, for triage
  uint64_t cycles = std::max<uint64_t>(1, plusarg_u64(env.context(), "rst_n_cycles", 1));
  for (uint64_t i = 0; i < cycles && env.running(); ++i) env.cycle();
  env.mem.in_reset = false;
  env.mem.hold_rules.clear();
  env.mem.error_rules.clear();
  env.mem.reset();
  env.model.reset();
  env.fault_windows.clear();
  dut->rst_n = 1;
}

// A single cycle of rst_n in the middle of two GEMMs' reads and writes, and
// then while an engine reset waits for a held read. In the first cycle
// after it a STATUS read and a RING_SIZE write are accepted, STATUS reads
// zero, every other register its reset value, the memory port stays idle
// through the sweep, and the next job matches the model.
void test_rst_n_one_cycle(Env& env) {
  bring_up(env);
  Layout layout;
  const unsigned unit = gemm_unit(env.build);
  uint64_t ring = kRingBase;
  for (unsigned round = 0; round < 2 && env.running(); ++round) {
    const char* what = round ? "rst_n during an engine reset" : "rst_n amid traffic";
    env.mem.settings = MemSettings();
    env.mem.settings.write_latency_min = 150;
    env.mem.settings.write_latency_max = 400;
    Job victim = gemm_job(env, layout, 0x56000 + 2 * round,
                          {make_gemm(env, 64, 4 * unit, 4 * unit, 1), make_gemm(env, 64, 4 * unit, 8 * unit, 1)},
                          {kSpadActBase, 0x80000});
    for (const PlacedGemm& placed : victim.gemms) env.model.dont_care.fill(placed.y_mem, 1, y_bytes(placed));
    env.model.dont_care.fill(env.slot_address(victim.slot) + kRecordOffset, 1, 32);
    if (round == 0) {
      env.ring_doorbell();
      if (!run_until(env, [&] { return env.mem.outstanding_reads() > 0 && env.mem.outstanding_writes() > 0; }, 400000,
                     "reads and writes outstanding together")) {
        return;
      }
      env.idle(env.random().below(200));
    } else {
      uint64_t x = instr_memory(victim.program[0]);
      size_t held = env.mem.held_addresses.size();
      env.mem.hold_rules.push_back({false, x, x + 64, 1, 1});
      env.ring_doorbell();
      if (!run_until(env, [&] { return env.mem.held_addresses.size() > held; }, 100000, "LOAD read held")) return;
      env.idle(20);
      env.write(kRegCtrl, kCtrlEnable | kCtrlEngineReset);
      env.idle(100 + env.random().below(100));
      uint32_t status = env.read(kRegStatus);
      env.report().check((status & kStatusResetting) && (status & kStatusBusy), "%s: STATUS 0x%x before rst_n", what, status);
    }
    std::printf("%s at cycle %" PRIu64 " with %u reads and %u writes outstanding\n", what, env.now(), env.mem.outstanding_reads(),
                env.mem.outstanding_writes());
    pulse_rst_n_once(env, what);
    env.mem.settings = MemSettings();

    uint64_t released = env.now();
    env.start_read(kRegStatus, 0);
    env.start_write(kRegRingSize, 8, 0xf, 0);
    env.cycle();
    env.context()->assertOn(true);
    finish_lite(env);
    env.report().check(env.lite_read_accept_cycle() == released + 1 && env.lite_write_accept_cycle() == released + 1,
                       "%s: STATUS read and RING_SIZE write accepted at %" PRIu64 " and %" PRIu64
                       ", not in the first cycle %" PRIu64,
                       what, env.lite_read_accept_cycle(), env.lite_write_accept_cycle(), released + 1);
    env.report().check_eq(env.last_read(), 0, "STATUS in the first cycle after rst_n");
    env.report().check_eq(env.read(kRegRingSize), 8, "RING_SIZE written in the first cycle after rst_n");
    for (const auto& reg : kResetValues) {
      uint32_t value = env.read(reg.address);
      env.report().check(value == reg.value, "%s: %s after rst_n is 0x%x, expected 0x%x", what, reg.name, value, reg.value);
    }
    uint64_t start = env.now();
    bool idle = true;
    while (env.running() && env.now() - start < 3000) {
      env.cycle();
      idle = idle && !env.dut()->m_axi_arvalid && !env.dut()->m_axi_awvalid && !env.dut()->m_axi_wvalid;
    }
    env.report().check(idle && env.mem.outstanding() == 0, "%s: the memory port was active after rst_n with no ring", what);
    env.wait_sweep();

    ring += 0x10000;
    env.setup_ring(ring, 8);
    gemm_job(env, layout, 0x56001 + 2 * round, {make_gemm(env, 24, 2 * unit, 2 * unit)});
    env.ring_doorbell();
    env.wait_idle(400000);
    env.run_model();
    env.report().check_eq(env.results.back().status, kStatusOk, "job after the one-cycle rst_n");
    env.compare_memory(what);
    env.check_registers();
    env.check_quiet();
  }
}

const CaseEntry kEngineResetFetch("engine_reset_fetch", test_engine_reset_fetch);
const CaseEntry kCrcLastBlock("crc_last_block", test_crc_last_block);
const CaseEntry kTagLastBlock("tag_last_block", test_tag_last_block);
const CaseEntry kEngineResetFirstCycle("engine_reset_first_cycle", test_engine_reset_first_cycle);
const CaseEntry kRstNOneCycle("rst_n_one_cycle", test_rst_n_one_cycle);
const CaseEntry kEngineResetQueued("engine_reset_queued", test_engine_reset_queued);

}  // namespace
}  // namespace smn
