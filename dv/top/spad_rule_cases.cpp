#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <iterator>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "smn_cases.h"
#include "smn_fault_env.h"
#include "smn_grants.h"
#include "smn_regs.h"

namespace smn {
namespace {

using namespace fault;

// weight blocks

// cycles between a tile read and a weight write that count as beside each other
constexpr uint64_t kNear = 4;
// a weight half is a group, of which a smaller build has the lower rows only
constexpr uint32_t kGroupBytes = 0x20000;

struct MemoryPace {
  const char* name;
  unsigned read_min, read_max, ar_stall, r_gap, interleave;
};

// Each round runs a GEMM whose sub-stages hold several weight blocks, over
// one of four memory paces. The weight bursts are held until X is loaded,
// and block j+1 is let go when the tile loader starts on block j, so the
// DMA writes block j+1 of a half while the tile loader reads block j.
// Outputs must match the model. The grant monitor shows the overlap, and a
// round without it fails. A 64-byte tile read takes every bank of a group
// row, so where a request is accepted only with its grant it never shares
// a cycle with a weight write to the same half. A round on a build with
// wide tile reads therefore needs a tile read of block j within four cycles
// of a write of block j+1.
// With +same_cycle=1, for a build with 32-byte tile reads, it needs a cycle
// in which both are accepted. With +check_acks=1 every tile read must also
// come after the acknowledgement of every DMA write to its words, since a
// block becomes readable only once its last beat is written.
void test_weight_blocks(Env& env) {
  bring_up(env);
  Layout layout;
  bool check_acks = plusarg_u64(env.context(), "check_acks", 0) != 0;
  bool same_cycle = plusarg_u64(env.context(), "same_cycle", 0) != 0;
  const unsigned unit = gemm_unit(env.build);
  const unsigned k = 8 * unit;
  const uint32_t payload = static_cast<uint32_t>(weight_payload_bytes(env.build, k));
  const uint32_t half_bytes = 64u * env.build.spad_depth;
  const MemoryPace paces[] = {
      {"fast memory", 4, 12, 0, 0, 0},
      {"random latency and stalls", 4, 40, 20, 20, 30},
      {"slow reads with gaps", 60, 140, 30, 40, 30},
      {"long fixed latency", 200, 200, 0, 0, 0},
  };
  const unsigned blocks_per_stage[] = {3, 4, 6, 2};
  // the held weight bursts wait for a whole block of tile reads
  env.write(kRegAxiTimeout, 100000);
  unsigned rounds_without = 0, rounds_ran = 0;

  for (unsigned round = 0; round < 8 && env.running(); ++round) {
    const MemoryPace& pace = paces[round % 4];
    unsigned per_stage = blocks_per_stage[(round + round / 4) % 4];
    while (per_stage > 1 && per_stage * payload > half_bytes) --per_stage;
    // N is a multiple of 32 and of NUM_PE
    unsigned per_unit = unit / env.build.num_pe;
    unsigned blocks = (2 * per_stage + per_unit - 1) / per_unit * per_unit;
    env.mem.settings = MemSettings();
    env.mem.settings.read_latency_min = pace.read_min;
    env.mem.settings.read_latency_max = pace.read_max;
    env.mem.settings.ar_stall = pace.ar_stall;
    env.mem.settings.r_gap = pace.r_gap;
    env.mem.settings.interleave = pace.interleave;

    size_t mark = top_trace().grants.size();
    // X and Y of a smaller build fit one group
    unsigned seq = env.build.spad_depth >= 1024 ? 64 : 16;
    Job job = gemm_job(env, layout, 0x41000 + round, {make_gemm(env, seq, k, blocks * env.build.num_pe, per_stage)});
    const PlacedGemm& placed = job.gemms[0];
    uint64_t x = instr_memory(job.program[0]);
    uint64_t x_bytes = static_cast<uint64_t>(seq) * placed.fields.x_pitch;
    uint64_t stride = block_bytes(env.build, k);

    // The weight bursts are held, and each block is released once the tile
    // loader starts on the one before, so its writes meet the reads of that one.
    env.mem.log_beats(true);
    env.mem.hold_rules.push_back({false, placed.weight_addr, placed.weight_addr + placed.weight_bytes, 2, -1});
    size_t records = env.record_responses.size();
    env.ring_doorbell();
    if (!run_until(env, [&] { return env.mem.beat_cycles(x, x + x_bytes).size() >= x_bytes / kBeatBytes; }, 400000, "X loaded")) {
      return;
    }
    unsigned released = 0;
    auto release = [&] {
      ++released;
      env.mem.release_held(false, placed.weight_addr, placed.weight_addr + released * stride);
    };
    release();
    size_t scanned = mark;
    std::pair<unsigned, unsigned> reading{~0u, ~0u};
    auto paced = [&] {
      const std::vector<GrantRecord>& grants = top_trace().grants;
      for (; scanned < grants.size(); ++scanned) {
        const GrantRecord& record = grants[scanned];
        if (record.kind != kGrantRequest || record.port != kPortTld || record.address >= kSpadActBase) continue;
        std::pair<unsigned, unsigned> block{record.address / kGroupBytes, (record.address % kGroupBytes) / payload};
        if (block != reading && released < blocks) release();
        reading = block;
      }
      // bursts the DMA issues later are held as they arrive, so a released block's are let go again
      if (released < blocks) {
        env.mem.release_held(false, placed.weight_addr, placed.weight_addr + released * stride);
      } else {
        env.mem.hold_rules.clear();
        env.mem.release_held();
      }
      return env.record_responses.size() != records;
    };
    if (!run_until(env, paced, 400000, "the paced weight-block job")) {
      std::printf("  %u of %u blocks let go, the tile loader last in block %u of half %u, STATUS 0x%x\n", released, blocks,
                  reading.second, reading.first, env.read(kRegStatus));
      for (const FaultEntry& entry : env.fault_log()) print_entry(entry);
      return;
    }
    env.mem.hold_rules.clear();
    env.mem.release_held();
    env.wait_idle(1000000);
    env.run_model();
    env.report().check_eq(env.results.back().status, kStatusOk, "weight-block job status");
    env.compare_memory();
    check_counters(env);
    if (!grant_trace_on(env)) return;

    // the tile loader's block and the DMA's blocks in each half, by cycle
    const std::vector<GrantRecord>& grants = top_trace().grants;
    std::map<uint64_t, std::vector<std::pair<unsigned, unsigned>>> tile_reads;
    std::map<uint64_t, std::vector<std::pair<unsigned, unsigned>>> dma_writes;
    std::vector<GrantRecord> tile_records;
    std::vector<uint64_t> write_cycles;
    std::vector<uint32_t> write_addresses;
    std::vector<uint64_t> ack_cycles;
    for (size_t i = mark; i < grants.size(); ++i) {
      const GrantRecord& record = grants[i];
      if (record.kind == kGrantWack && record.port == kPortDmaw) ack_cycles.push_back(record.cycle);
      if (record.kind != kGrantRequest || record.address >= kSpadActBase) continue;
      unsigned half = record.address / kGroupBytes;
      unsigned block = (record.address % kGroupBytes) / payload;
      if (record.port == kPortTld) {
        tile_reads[record.cycle].push_back({half, block});
        tile_records.push_back(record);
      }
      if (record.port == kPortDmaw) {
        dma_writes[record.cycle].push_back({half, block});
        write_cycles.push_back(record.cycle);
        write_addresses.push_back(record.address);
      }
    }
    // first and last cycle of each block's reads and writes
    std::map<std::pair<unsigned, unsigned>, std::pair<uint64_t, uint64_t>> read_span, write_span;
    auto widen = [](std::pair<uint64_t, uint64_t>& span, uint64_t cycle) {
      if (!span.first) span.first = cycle;
      span.second = cycle;
    };
    for (const auto& cycle : tile_reads) {
      for (const auto& read : cycle.second) widen(read_span[read], cycle.first);
    }
    for (const auto& cycle : dma_writes) {
      for (const auto& write : cycle.second) widen(write_span[write], cycle.first);
    }
    for (const auto& span : write_span) {
      const auto& read = read_span[span.first];
      std::printf("  half %u block %u: written %" PRIu64 " to %" PRIu64 ", read %" PRIu64 " to %" PRIu64 "\n", span.first.first,
                  span.first.second, span.second.first, span.second.second, read.first, read.second);
    }
    // tile reads with a weight write of the next block of their half in the same cycle, and within a few cycles
    unsigned same_half = 0, next_block = 0, interleaved = 0;
    for (const auto& cycle : tile_reads) {
      auto writes = dma_writes.find(cycle.first);
      if (writes != dma_writes.end()) {
        bool same = false, next = false;
        for (const auto& read : cycle.second) {
          for (const auto& write : writes->second) {
            same = same || read.first == write.first;
            next = next || (read.first == write.first && write.second == read.second + 1);
          }
        }
        same_half += same;
        next_block += next;
      }
      bool near = false;
      for (auto write = dma_writes.lower_bound(cycle.first > kNear ? cycle.first - kNear : 0);
           write != dma_writes.end() && write->first <= cycle.first + kNear && !near; ++write) {
        for (const auto& read : cycle.second) {
          for (const auto& block : write->second) near = near || (read.first == block.first && block.second == read.second + 1);
        }
      }
      interleaved += near;
    }
    std::printf("round %u, %s: %u blocks of %u bytes, %u a sub-stage; %zu tile reads and %zu weight writes accepted, "
                "%u cycles with both in one half, %u with the write in the next block, %u tile reads within %" PRIu64
                " cycles of a write of the next block\n",
                round, pace.name, blocks, payload, per_stage, tile_reads.size(), write_cycles.size(), same_half, next_block,
                interleaved, kNear);
    env.report().check(!tile_reads.empty() && !write_cycles.empty(), "round %u: no tile read or weight write in the trace", round);
    bool overlap = same_cycle ? next_block > 0 : interleaved > 0;
    if (!overlap) ++rounds_without;
    env.report().check(overlap,
                       "round %u (%s): the tile loader never read block j of a half %s the DMA wrote block j+1 of it", round,
                       pace.name, same_cycle ? "in a cycle in which" : "within a few cycles of a cycle in which");

    ++rounds_ran;
    if (!check_acks) continue;
    env.report().check(ack_cycles.size() >= write_cycles.size(), "round %u: %zu weight writes, %zu acknowledged", round,
                       write_cycles.size(), ack_cycles.size());
    // the last write of each word up to each read, and its acknowledgement
    std::map<uint32_t, size_t> last_write;
    size_t next_write = 0;
    unsigned early = 0;
    for (const GrantRecord& read : tile_records) {
      while (next_write < write_cycles.size() && write_cycles[next_write] <= read.cycle) {
        for (unsigned lane = 0; lane < 4; ++lane) last_write[write_addresses[next_write] + 8 * lane] = next_write;
        ++next_write;
      }
      for (uint32_t word : request_words(read)) {
        auto write = last_write.find(word);
        if (write == last_write.end()) continue;
        bool acked = write->second < ack_cycles.size() && ack_cycles[write->second] < read.cycle;
        if (acked) continue;
        if (early++ < 4) {
          std::printf("  tile read of 0x%05x accepted at cycle %" PRIu64 ", the write of that word accepted at cycle %" PRIu64
                      " and acknowledged at %" PRId64 "\n",
                      word, read.cycle, write_cycles[write->second],
                      write->second < ack_cycles.size() ? static_cast<int64_t>(ack_cycles[write->second]) : -1);
        }
        break;
      }
    }
    env.report().check(early == 0, "round %u: %u tile reads accepted before the acknowledgement of a weight write to their words",
                       round, early);
  }
  env.report().check(rounds_ran == 8, "%u of 8 rounds ran", rounds_ran);
  env.report().check(rounds_without == 0, "%u rounds without a tile read beside a weight write of the next block", rounds_without);
  finish_checks(env);
}

// engine reset beside a faulty read

bool covers(const GrantRecord& record, uint32_t word) {
  std::vector<uint32_t> words = request_words(record);
  return std::find(words.begin(), words.end(), word) != words.end();
}

// A double-bit error in an X word of a GEMM (two words in consecutive rows
// for the abort), and a software engine reset or ABORT written a few rows
// ahead of, at or after the array's read of it, so that in some rounds the
// read has been accepted and not yet returned when the engine aborts. An
// engine reset must end without HALTED and without an engine fault, and no
// accepted read may still be out when the engine reset falls. Every read
// that found a planted word is logged once, primary or secondary, whether it
// was accepted before or after the abort, and the next job must match the
// model.
void interrupt_faulty_read(Env& env, bool abort) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;
  if (!grant_trace_on(env)) return;
  env.mem.log_beats(true);
  env.lite_gap = 0;
  const unsigned unit = gemm_unit(env.build);
  const char* action = abort ? "abort" : "engine reset";
  const struct {
    unsigned rows_ahead;
    unsigned delay;
  } placements[] = {{8, 0}, {5, 0}, {3, 0}, {2, 0}, {1, 0}, {0, 0}, {0, 2}, {0, 5}, {4, 1}, {1, 3}};
  unsigned in_flight = 0;

  unsigned round = 0;
  for (const auto& placement : placements) {
    if (!env.running()) return;
    const unsigned seq = 32;
    Job victim = gemm_job(env, layout, (abort ? 0x44000 : 0x42000) + 2 * round, {make_gemm(env, seq, 2 * unit, 2 * unit, 1)});
    const PlacedGemm& placed = victim.gemms[0];
    const unsigned pitch = placed.fields.x_pitch;
    uint64_t x = instr_memory(victim.program[0]);
    uint64_t x_bytes = static_cast<uint64_t>(seq) * pitch;
    env.mem.hold_rules.push_back({false, placed.weight_addr, placed.weight_addr + placed.weight_bytes, 2, -1});
    uint32_t faults = env.read(kRegFaultCount);
    size_t mark = top_trace().grants.size();
    env.ring_doorbell();
    if (!run_until(env, [&] { return env.mem.beat_cycles(x, x + x_bytes).size() >= x_bytes / kBeatBytes; }, 400000, "X loaded")) {
      return;
    }
    env.idle(100);
    unsigned row = 12 + env.random().below(seq - 14);
    uint32_t word = placed.fields.x_addr + row * pitch + 8 * env.random().below(4);
    uint32_t trigger = placed.fields.x_addr + (row - placement.rows_ahead) * pitch;
    Planted planted;
    for (unsigned i = 0; i < (abort ? 2u : 1u); ++i) {
      rams.flip_double(word + i * pitch);
      planted[word + i * pitch] = env.now();
    }
    env.mem.hold_rules.clear();
    env.mem.release_held();

    size_t scanned = mark;
    auto trigger_read = [&] {
      const std::vector<GrantRecord>& grants = top_trace().grants;
      for (; scanned < grants.size(); ++scanned) {
        const GrantRecord& record = grants[scanned];
        if (record.kind == kGrantRequest && record.port == kPortStr && covers(record, trigger)) return true;
      }
      return false;
    };
    if (!run_until(env, trigger_read, 400000, "stream read of the trigger row")) return;
    env.idle(placement.delay);
    env.start_write(kRegCtrl, kCtrlEnable | (abort ? kCtrlAbort : kCtrlEngineReset), 0xf, 0);
    while (env.lite_busy() && env.running()) env.cycle();
    uint64_t written = env.lite_write_accept_cycle();
    if (abort) {
      env.wait_idle(400000);
      uint64_t record = env.slot_address(victim.slot) + kRecordOffset;
      env.report().check_eq(env.mem.memory.read32(record) & 0xff, kStatusAborted, "record status of the aborted job");
      env.model.dont_care.fill(record, 1, 32);
    } else {
      uint32_t status = env.read(kRegStatus);
      while (env.running() && (status & kStatusResetting) && env.now() - written < 200000) status = env.read(kRegStatus);
      env.report().check(!(status & kStatusResetting), "round %u: RESETTING still set %" PRIu64 " cycles after the request", round,
                         env.now() - written);
      env.report().check(!(status & kStatusHalted) && (status & kStatusSweepDone), "round %u: STATUS 0x%x after the engine reset",
                         round, status);
    }
    env.report().check_eq(env.read(kRegLastStatus) & 0xff, abort ? kStatusAborted : kStatusEngineReset,
                          "LAST_STATUS of the interrupted job");

    // the planted words' reads against the abort and the log
    uint64_t aborted = first_state_cycle(mark, kStateAbort, true);
    ReadTrace trace = trace_reads(mark, planted);
    std::vector<FaultEntry> entries = entries_since(env, faults);
    std::string what = std::string(action) + " round " + std::to_string(round);
    std::vector<uint32_t> found = check_accounting(env, trace, planted, entries, what.c_str());
    env.report().check(aborted != 0 && (abort || !trace.resets.empty()), "round %u: no abort or engine reset in the trace", round);
    bool pending = false;
    unsigned after = 0;
    for (const TracedRead& read : trace.reads) {
      if (read.bad.empty()) continue;
      pending = pending || (read.request.cycle < aborted && read.returned >= aborted);
      after += read.request.cycle >= aborted;
      std::printf("round %u: read of 0x%05x accepted at cycle %" PRIu64 ", returned at %" PRIu64 "%s\n", round,
                  read.bad.front(), read.request.cycle, read.returned, read.poison ? " poisoned" : "");
    }
    in_flight += pending;
    std::printf("round %u: word 0x%05x of row %u, %s written %u rows ahead after %u cycles at %" PRIu64 ", abort at %" PRIu64
                ", %zu reads found a planted word, %u of them accepted after the abort, %s in flight at the abort\n",
                round, word, row, action, placement.rows_ahead, placement.delay, written, aborted, found.size(), after,
                pending ? "one" : "none");
    for (const FaultEntry& entry : entries) {
      bool planted_entry = entry.code == kEvEccDouble && planted.count(static_cast<uint32_t>(entry.address)) &&
                           entry.unit == kUnitArray && entry.job == victim.tag;
      if (!env.report().check(planted_entry && entry.fault_class != 4, "round %u: unexpected log entry", round)) print_entry(entry);
    }

    // the next job, on the swept or rewritten scratchpad
    for (const PlacedGemm& gemm : victim.gemms) env.model.dont_care.fill(gemm.y_mem, 1, y_bytes(gemm));
    Job next = gemm_job(env, layout, (abort ? 0x44001 : 0x42001) + 2 * round, {make_gemm(env, 24, 2 * unit, 2 * unit)});
    env.ring_doorbell();
    env.wait_idle(400000);
    env.run_model([&](unsigned slot) {
      JobScript script;
      if (slot == victim.slot) (abort ? script.abort_attempt : script.engine_reset_attempt) = 0;
      return script;
    });
    env.report().check_eq(env.results.back().status, kStatusOk, "job after the interruption");
    env.report().check_eq(env.results.back().tag, next.tag, "tag of the job after the interruption");
    env.compare_memory();
    check_counters(env);
    env.check_quiet();
    clear_fault_irq(env);
    ++round;
  }
  env.report().check(round == std::size(placements), "%u of %zu rounds ran", round, std::size(placements));
  std::printf("%u of %u %ss met a read of a planted word in flight\n", in_flight, round, action);
  env.report().check(in_flight >= 2, "only %u %ss met a read of a planted word in flight", in_flight, action);
}

void test_engine_reset_read(Env& env) { interrupt_faulty_read(env, false); }
void test_abort_read(Env& env) { interrupt_faulty_read(env, true); }

// resets amid attention traffic

// the ports with a handshake in the last cycles, kept up to date from the trace
class PortActivity {
 public:
  explicit PortActivity(size_t mark) : scanned_(mark) { last_.fill(0); }

  void update() {
    const std::vector<GrantRecord>& grants = top_trace().grants;
    for (; scanned_ < grants.size(); ++scanned_) {
      const GrantRecord& record = grants[scanned_];
      if (record.kind == kGrantRequest) {
        last_[record.port] = record.cycle + 1;
        ++count_[record.port];
      }
    }
  }

  bool active(unsigned port, uint64_t now, uint64_t window) const { return last_[port] && last_[port] + window > now; }
  unsigned busy(uint64_t now, uint64_t window) const {
    unsigned ports = 0;
    for (unsigned port = 0; port < kPorts; ++port) ports += active(port, now, window);
    return ports;
  }
  uint64_t count(unsigned port) const { return count_[port]; }
  std::string names(uint64_t now, uint64_t window) const {
    std::string text;
    for (unsigned port = 0; port < kPorts; ++port) {
      if (active(port, now, window)) text += std::string(text.empty() ? "" : " ") + kPortNames[port];
    }
    return text;
  }

 private:
  size_t scanned_;
  std::array<uint64_t, kPorts> last_;
  std::array<uint64_t, kPorts> count_{};
};

LayerJob attention_layer(Env& env, Images& images, uint32_t tag) {
  const LayerShape shape{64, 128, 2, 256};
  LayerParams params = random_layer(env.random(), env.build, shape);
  LayerOptions options;
  options.in_place_softmax = env.random().chance(50);
  LayerJob layer = layer_job(env, images, tag, {params}, options, random_valid(env.random(), shape.seq));
  env.report().check(layer.fits, "the attention layer does not fit the build");
  return layer;
}

// AXI records of the grant monitor in [from, to) that carry any of bits
std::vector<GrantRecord> axi_records(size_t mark, uint64_t from, uint64_t to, uint32_t bits) {
  std::vector<GrantRecord> found;
  const std::vector<GrantRecord>& grants = top_trace().grants;
  for (size_t i = mark; i < grants.size(); ++i) {
    const GrantRecord& record = grants[i];
    if (record.kind == kGrantAxi && record.cycle >= from && record.cycle < to && (record.detail & bits)) found.push_back(record);
  }
  return found;
}

// A layer with attention runs until the scratchpad serves the round's port
// and at least three others within the last 16 cycles (one other for the
// layer norm, which mostly runs alone), and then rst_n
// falls, or the engine reset is written. During rst_n every ready and valid
// of both ports is low from the cycle it falls, and the monitor sees no
// transfer. In the first cycle after rst_n a register read and a doorbell
// are accepted: the read returns the reset STATUS and the doorbell is
// ignored, because RING_SIZE is zero again. For the engine reset no address
// is presented anew on the memory port from the abort on, no transfer of the
// memory port is accepted while the engine is held in reset, and a doorbell
// goes in in the first cycle in which STATUS shows the reset done. From the
// second round on the end is expected as long after the engine leaves reset
// as in the round before, and the polls stop 32 cycles ahead of it. Odd
// rounds then read STATUS in the cycle before the end, which must still show
// the reset under way, and even rounds read it with the doorbell, which must
// show it done. The next layer must match the model and the direct
// computation.
void reset_amid_attention(Env& env, bool engine) {
  bring_up(env);
  env.model.build_all_steps();
  Images images;
  if (!grant_trace_on(env)) return;
  env.lite_gap = 0;
  const unsigned targets[] = {kPortSmx, kPortTld, kPortLnm, kPortRqw, kPortDmaw, kPortStr};
  const uint64_t window = 16;
  uint64_t ring = kRingBase;
  unsigned reads_at_first = 0, polls_just_before = 0;
  uint64_t sweep_cycles = 0;

  unsigned round = 0;
  for (unsigned target : targets) {
    if (!env.running()) return;
    LayerJob victim = attention_layer(env, images, 0x43000 + 2 * round);
    size_t mark = top_trace().grants.size();
    PortActivity activity(mark);
    size_t records = env.record_responses.size();
    unsigned skip = env.random().below(4);
    bool reached = false;
    env.ring_doorbell();
    auto busy = [&] {
      activity.update();
      if (reached || env.record_responses.size() != records) return true;
      uint64_t now = env.now();
      if (!activity.active(target, now, 2) || activity.busy(now, window) < (target == kPortLnm ? 2u : 4u)) return false;
      reached = skip-- == 0;
      return reached;
    };
    if (!run_until(env, busy, 2000000, "the scratchpad busy with the round's port")) return;
    if (!env.report().check(env.record_responses.size() == records, "round %u: the layer ended before %s was busy beside other ports",
                            round, kPortNames[target])) {
      return;
    }
    std::printf("round %u: %s at cycle %" PRIu64 " with %s served in the last %" PRIu64 " cycles\n", round,
                engine ? "engine reset" : "rst_n", env.now(), activity.names(env.now(), window).c_str(), window);
    for (uint64_t output : victim.outputs) env.model.dont_care.fill(output, 1, static_cast<uint64_t>(64) * 128);
    uint64_t slot = env.slot_address(victim.job.slot);
    LayerJob next;

    if (!engine) {
      env.model.dont_care.fill(slot + kRecordOffset, 1, 32);
      Vsmn_npu_top* dut = env.dut();
      dut->rst_n = 0;
      dut->eval();
      // the interrupt lines follow their registers, so only they may stay high until the first edge
      std::string active = active_pins(dut, false);
      env.report().check(active.empty(), "round %u:%s high in the cycle rst_n falls", round, active.c_str());
      uint64_t low_from = env.now();
      env.mem.in_reset = true;
      unsigned cycles = 4 + env.random().below(12);
      for (unsigned i = 0; i < cycles && env.running(); ++i) {
        env.cycle();
        active = active_pins(dut);
        env.report().check(active.empty(), "round %u:%s high %u cycles into rst_n", round, active.c_str(), i + 1);
      }
      uint64_t low_to = env.now();
      env.mem.in_reset = false;
      env.mem.reset();
      env.model.reset();
      env.fault_windows.clear();
      dut->rst_n = 1;
      std::vector<GrantRecord> moved = axi_records(mark, low_from, low_to, kAxiMemory | kAxiLite);
      env.report().check(moved.empty(), "round %u: %zu transfers accepted during rst_n, the first at cycle %" PRIu64, round,
                         moved.size(), moved.empty() ? 0 : moved.front().cycle);

      // a STATUS read and a doorbell in the first cycle
      uint64_t released = env.now();
      env.start_read(kRegStatus, 0);
      env.start_write(kRegRingTail, 1, 0xf, 0);
      while (env.lite_busy() && env.running()) env.cycle();
      env.report().check(env.lite_read_accept_cycle() == released + 1 && env.lite_write_accept_cycle() == released + 1,
                         "round %u: STATUS read and doorbell accepted at %" PRIu64 " and %" PRIu64 ", not in the first cycle %" PRIu64,
                         round, env.lite_read_accept_cycle(), env.lite_write_accept_cycle(), released + 1);
      env.report().check_eq(env.last_read(), 0, "STATUS in the first cycle after rst_n");
      env.report().check_eq(env.read(kRegRingTail), 0, "RING_TAIL after a doorbell with RING_SIZE zero");
      env.report().check_eq(env.read(kRegRingHead), 0, "RING_HEAD after rst_n");
      uint64_t start = env.now();
      bool quiet = true;
      while (env.running() && env.now() - start < 300) {
        env.cycle();
        quiet = quiet && !env.dut()->m_axi_arvalid && !env.dut()->m_axi_awvalid && !env.dut()->m_axi_wvalid;
      }
      env.report().check(quiet, "round %u: the memory port was active after rst_n with no ring", round);
      env.wait_sweep();
      ring += 0x10000;
      env.setup_ring(ring, 8);
    } else {
      // the next job waits in the ring for the doorbell after the reset
      next = attention_layer(env, images, 0x43001 + 2 * round);
      env.start_write(kRegCtrl, kCtrlEnable | kCtrlEngineReset, 0xf, 0);
      while (env.lite_busy() && env.running()) env.cycle();
      uint64_t written = env.lite_write_accept_cycle();

      // STATUS polled from the engine reset on, as fast as the port answers
      const uint64_t quiet = 32;
      uint64_t fell = 0, left_reset = 0, expected = 0;
      bool polling = false;
      bool aim_before = round % 2 == 1;
      std::vector<std::pair<uint64_t, uint32_t>> polls;
      auto done = [&] {
        uint32_t state = top_trace().state;
        uint64_t now = env.now();
        if (!fell && engine_in_reset(state)) fell = now;
        if (fell && !left_reset && !engine_in_reset(state)) {
          left_reset = now;
          if (sweep_cycles) expected = left_reset + sweep_cycles;
        }
        bool end = fell && (state & kStateEngineRstN) && !(state & kStateResetting) && (state & kStateSweepDone);
        if (fell && !env.lite_busy()) {
          if (polling) polls.push_back({env.lite_read_accept_cycle(), env.last_read()});
          bool near = expected && now + quiet >= expected;
          bool aimed = aim_before && expected && now + 2 == expected;
          polling = !end && (!near || aimed);
          if (polling) env.start_read(kRegStatus, 0);
        }
        return end;
      };
      if (!run_until(env, done, 200000, "the engine reset and its sweep")) return;
      // the state changed at the edge just passed, so a read at the next edge is the first to see it
      uint64_t first = env.now() + 1;
      if (left_reset) sweep_cycles = first - left_reset;
      bool read_first = !env.lite_busy();
      if (read_first) env.start_read(kRegStatus, 0);
      env.start_write(kRegRingTail, env.tail(), 0xf, 0);
      env.model.set_tail(env.tail());
      while (env.lite_busy() && env.running()) env.cycle();
      polls.push_back({env.lite_read_accept_cycle(), env.last_read()});
      env.report().check(env.lite_write_accept_cycle() == first, "round %u: doorbell accepted at cycle %" PRIu64 ", not %" PRIu64,
                         round, env.lite_write_accept_cycle(), first);
      if (read_first) {
        env.report().check(env.lite_read_accept_cycle() == first, "round %u: STATUS read accepted at cycle %" PRIu64 ", not %" PRIu64,
                           round, env.lite_read_accept_cycle(), first);
        reads_at_first += env.lite_read_accept_cycle() == first;
      }
      // every poll before the first cycle shows the reset under way, every one from it on shows it done
      unsigned wrong = 0;
      uint64_t last_before = 0;
      for (const auto& poll : polls) {
        bool shown_done = !(poll.second & (kStatusResetting | kStatusHalted)) && (poll.second & kStatusSweepDone);
        if (poll.first < first) last_before = std::max(last_before, poll.first);
        if (shown_done != (poll.first >= first) && wrong++ < 4) {
          std::printf("  STATUS 0x%x read at cycle %" PRIu64 ", the first cycle of the end is %" PRIu64 "\n", poll.second, poll.first,
                      first);
        }
      }
      env.report().check(wrong == 0, "round %u: %u STATUS reads disagree with the end of the reset at cycle %" PRIu64, round, wrong,
                         first);
      polls_just_before += last_before + 1 == first;

      uint64_t requested = first_state_cycle(mark, kStateResetRequest, true);
      uint64_t aborted = first_state_cycle(mark, kStateAbort, true);
      uint64_t in_reset = 0, rose = 0;
      for (size_t i = mark; i < top_trace().grants.size(); ++i) {
        const GrantRecord& record = top_trace().grants[i];
        if (record.kind != kGrantState) continue;
        if (!in_reset && engine_in_reset(record.detail)) in_reset = record.cycle;
        if (in_reset && !rose && !engine_in_reset(record.detail)) rose = record.cycle;
      }
      std::printf("round %u: engine reset written at %" PRIu64 ", requested %" PRIu64 ", abort %" PRIu64 ", engine in reset %" PRIu64
                  " to %" PRIu64 ", done for the doorbell at %" PRIu64 " (expected at %" PRIu64 "), %zu STATUS polls,"
                  " the last before it at %" PRIu64 "\n",
                  round, written, requested, aborted, in_reset, rose, first, expected, polls.size(), last_before);
      env.report().check(requested && aborted && in_reset && rose, "round %u: the reset's steps are missing from the trace", round);
      std::vector<GrantRecord> presented = axi_records(mark, aborted, first, kAxiArPresented | kAxiAwPresented);
      env.report().check(presented.empty(),
                         "round %u: %zu memory addresses presented from the abort to the end of the reset, the first at cycle %" PRIu64,
                         round, presented.size(), presented.empty() ? 0 : presented.front().cycle);
      std::vector<GrantRecord> moved = axi_records(mark, in_reset, rose, kAxiMemory);
      env.report().check(moved.empty(), "round %u: %zu memory transfers while the engine was in reset", round, moved.size());
      ReadTrace reads = trace_reads(mark);
      env.report().check(reads.pending_at_reset == 0, "round %u: %u accepted reads still out when the engine reset fell", round,
                         reads.pending_at_reset);
    }

    // the next layer, bit-exact
    if (!engine) {
      next = attention_layer(env, images, 0x43001 + 2 * round);
      env.ring_doorbell();
    }
    env.wait_idle(2000000);
    size_t first_result = env.results.size();
    env.run_model([&](unsigned job_slot) {
      JobScript script;
      if (engine && job_slot == victim.job.slot) script.engine_reset_attempt = 0;
      return script;
    });
    if (env.report().check(!env.results.empty() && env.results.back().status == kStatusOk, "round %u: the next layer failed", round)) {
      std::printf("round %u: next layer 0x%x retired OK, %zu jobs run by the model\n", round, env.results.back().tag,
                  env.results.size() - first_result);
    }
    if (engine) env.report().check_eq(env.results.at(env.results.size() - 2).status, kStatusEngineReset, "job met by the engine reset");
    env.compare_memory();
    check_counters(env);
    check_layer_outputs(env, next);
    env.check_quiet();
    clear_fault_irq(env);
    ++round;
  }
  env.report().check(round == std::size(targets), "%u of %zu rounds ran", round, std::size(targets));
  env.report().check_eq(env.read(kRegFaultCount), 0, "FAULT_COUNT after resets alone");
  if (engine) {
    std::printf("%u rounds read STATUS in the first cycle, %u polled it in the cycle before\n", reads_at_first, polls_just_before);
    env.report().check(reads_at_first > 0 && polls_just_before > 0,
                       "the first cycle of the reset's end was not bracketed: %u reads in it, %u polls in the cycle before",
                       reads_at_first, polls_just_before);
  }
}

void test_rst_n_attention(Env& env) { reset_amid_attention(env, false); }
void test_engine_reset_attention(Env& env) { reset_amid_attention(env, true); }

const CaseEntry kWeightBlocks("weight_blocks", test_weight_blocks);
const CaseEntry kEngineResetRead("engine_reset_read", test_engine_reset_read);
const CaseEntry kAbortRead("abort_read", test_abort_read);
const CaseEntry kRstNAttention("rst_n_attention", test_rst_n_attention);
const CaseEntry kEngineResetAttention("engine_reset_attention", test_engine_reset_attention);

}  // namespace
}  // namespace smn
