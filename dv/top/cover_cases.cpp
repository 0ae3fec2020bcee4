#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "smn_cases.h"
#include "smn_fault_env.h"
#include "smn_psum.h"
#include "smn_trace.h"

namespace smn {
namespace {

using namespace fault;

// parity errors in one row

// A GEMM of four K chunks into one bank. Elements of one row get parity
// errors after the first chunk wrote them, and the second chunk reads them.
void psum_row(Env& env, unsigned count, uint32_t tag) {
  bring_up(env);
  env.model.build_all_steps();
  PsumBench bench(env);
  if (!bench.ready(env)) return;

  unsigned unit = gemm_unit(env.build);
  unsigned seq = 16 + env.random().below(49);
  unsigned row = env.random().below(seq);
  GemmCase gemm = make_gemm(env, seq, 4 * unit, unit);
  Job job = gemm_job(env, bench.layout, tag, {gemm});
  uint32_t faults = env.read(kRegFaultCount);
  env.write(kRegFaultAck, faults);
  uint32_t lost = env.read(kRegFaultLost);
  uint32_t dropped = env.read(kRegFaultDropped);
  env.ring_doorbell();

  Planted planted;
  std::vector<unsigned> elements = pick_elements(env, count);
  plant_psum(env, bench.rams, gemm, {row}, elements, planted);
  env.wait_idle(400000);
  if (!env.report().check(planted.psum.size() == count, "%u elements of row %u planted", count, row)) return;
  std::printf("parity errors in %u elements of row %u of a GEMM of %u rows\n", count, row, seq);

  // every planted element lies in one read of one bank row
  Outcome out = account(env, job, planted, faults, dropped, lost);
  uint64_t planted_first = *planted.psum.begin();
  unsigned bank = static_cast<unsigned>(planted_first >> 14) & 1;
  unsigned row_read = static_cast<unsigned>(planted_first >> 8) & 0x3f;
  Fault want;
  psum_read_fault(bank, row_read, elements, want);
  env.report().check_eq(out.logged, 1, "faults logged for one partial-sum read");
  env.report().check_eq(out.dropped, 0, "faults dropped for one partial-sum read");
  if (!out.log.empty()) {
    const FaultEntry& entry = out.log.front();
    env.report().check(entry.code == want.code && entry.unit == want.unit && entry.address == want.address,
                       "%u bad elements in row %u of bank %u: logged code 0x%02x unit %u address 0x%" PRIx64
                       ", expected code 0x%02x unit %u address 0x%" PRIx64,
                       count, row_read, bank, entry.code, entry.unit, entry.address, want.code, want.unit, want.address);
  }
  expect_result(env, job, out, "job after one row read");
}

void test_psum_parity(Env& env) { psum_row(env, 1, 0x38000); }

void test_psum_dropped(Env& env) { psum_row(env, 4 + env.random().below(5), 0x38100); }

// bursts from two sources

// Every row of the pass gets parity errors after the first chunk wrote it,
// and double-bit errors sit in the second chunk's activation words of
// ecc_rows rows from ecc_first, words_per_row words each. The second chunk
// then meets the stream's and the accumulator's faults in the same cycles.
// How soon the abort stops the reads is not fixed, so the split into logged
// and dropped faults is taken as it comes and checked against the rules.
void burst(Env& env, unsigned elements_per_row, unsigned ecc_first, unsigned ecc_rows, unsigned words_per_row) {
  bring_up(env);
  env.model.build_all_steps();
  env.mem.log_beats(true);
  PsumBench bench(env);
  if (!bench.ready(env)) return;

  unsigned unit = gemm_unit(env.build);
  GemmCase gemm = make_gemm(env, kPsumRows, 4 * unit, unit);
  Job job = gemm_job(env, bench.layout, 0x39000, {gemm});
  const PlacedGemm& placed = job.gemms.front();
  uint64_t x_mem = instr_memory(job.program.front());
  uint64_t x_end = x_mem + static_cast<uint64_t>(kPsumRows) * placed.fields.x_pitch;

  Planted planted;
  for (unsigned row = ecc_first; row < ecc_first + ecc_rows; ++row) {
    for (unsigned w = 0; w < words_per_row; ++w) {
      planted.words.insert(placed.fields.x_addr + row * placed.fields.x_pitch + env.build.pe_mults + 8 * w);
    }
  }

  uint32_t faults = env.read(kRegFaultCount);
  env.write(kRegFaultAck, faults);
  uint32_t lost = env.read(kRegFaultLost);
  uint32_t dropped = env.read(kRegFaultDropped);
  uint64_t waits = top_trace().event_waits;
  env.ring_doorbell();

  // activation words are flipped once the LOAD has written them
  uint64_t loaded_at = 0;
  bool flipped = false;
  auto plant_words = [&] {
    if (flipped) return;
    if (!loaded_at && env.mem.last_beat_cycle(x_end - kBeatBytes, x_end) != 0) loaded_at = env.now();
    if (loaded_at && env.now() - loaded_at >= 20) {
      for (uint32_t word : planted.words) bench.spad.flip_double(word);
      flipped = true;
    }
  };
  while (env.running() && !loaded_at) {
    env.cycle();
    plant_words();
  }
  std::vector<unsigned> rows;
  for (unsigned row = 0; row < kPsumRows; ++row) rows.push_back(row);
  plant_psum(env, bench.rams, gemm, rows, pick_elements(env, elements_per_row), planted, plant_words);
  env.report().check(flipped, "activation words flipped before the watch of the banks ended");
  env.wait_idle(400000);
  std::printf("an event waited at a full error-manager queue in %" PRIu64 " cycles\n", top_trace().event_waits - waits);

  Outcome out = account(env, job, planted, faults, dropped, lost);
  expect_result(env, job, out, "job after the burst");
}

// two reads in one cycle

void overlap(Env& env, unsigned second_from, unsigned drain_gap, unsigned ecc_first, unsigned ecc_rows) {
  bring_up(env);
  env.model.build_all_steps();
  PsumBench bench(env);
  if (!bench.ready(env)) return;
  env.write(kRegIrqEnable, SMN_IRQ_FAULT);
  overlap_job(env, bench, 0x39100, second_from, drain_gap, ecc_first, ecc_rows);
}

void test_psum_overlap(Env& env) { overlap(env, 0, 8, 0, 0); }

void test_psum_three_sources(Env& env) { overlap(env, 16, 16, 24, 8); }

void test_event_burst(Env& env) { burst(env, 4, 8, 8, 1); }

// all four words of the chunk in each row
void test_event_burst_words(Env& env) { burst(env, 1, 4, 16, 4); }

const CaseEntry kPsumParity("psum_parity", test_psum_parity);
const CaseEntry kPsumDropped("psum_dropped", test_psum_dropped);
const CaseEntry kPsumOverlap("psum_overlap", test_psum_overlap);
const CaseEntry kPsumThreeSources("psum_three_sources", test_psum_three_sources);
const CaseEntry kEventBurst("event_burst", test_event_burst);
const CaseEntry kEventBurstWords("event_burst_words", test_event_burst_words);

}  // namespace
}  // namespace smn
