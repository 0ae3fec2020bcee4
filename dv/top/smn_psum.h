#ifndef SMN_PSUM_H
#define SMN_PSUM_H

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "smn_fault_env.h"

namespace smn {
namespace fault {

constexpr unsigned kPsumRows = 64;

// {bank, row[5:0], column[7:0]}
inline uint64_t psum_address(unsigned bank, unsigned row, unsigned column) {
  return (bank << 14) | (row << 8) | column;
}

// The register-file columns of each partial-sum bank, whose words at row r
// together hold the row's partial sums and their parity bits.
struct PsumRams {
  std::array<std::vector<size_t>, 2> columns;

  explicit PsumRams(Env& env) {
    const auto& instances = env.sram.instances();
    for (unsigned bank = 0; bank < 2; ++bank) {
      std::string key = "u_accum.g_bank[" + std::to_string(bank) + "].";
      for (unsigned column = 0;; ++column) {
        std::string name = ".g_col[" + std::to_string(column) + "].";
        size_t found = kNone;
        for (size_t i = 0; i < instances.size(); ++i) {
          const std::string& scope = instances[i].name;
          if (!instances[i].macro && scope.find(key) != std::string::npos && scope.find(name) != std::string::npos) found = i;
        }
        if (found == kNone) break;
        columns[bank].push_back(found);
      }
    }
  }

  bool complete(const Build& build) const {
    size_t needed = (33 * build.num_pe + 63) / 64;
    return columns[0].size() >= needed && columns[1].size() >= needed;
  }

  bool bit(unsigned bank, unsigned row, unsigned offset, Env& env) const {
    return (env.sram.peek(columns[bank][offset / 64], row) >> (offset % 64)) & 1;
  }

  void flip(unsigned bank, unsigned row, unsigned offset, Env& env) const {
    env.sram.flip(columns[bank][offset / 64], row, offset % 64);
  }

  static constexpr size_t kNone = static_cast<size_t>(-1);
};

// Where the data bits and the parity bit of each element sit in a bank row.
// The packing is not part of any contract, so it is found by matching the
// first chunk's sums, computed here from the operands, against the words
// that chunk wrote.
struct PsumLayout {
  unsigned data = 0;
  unsigned parity = 0;
  unsigned num_pe = 0;
  unsigned data_offset(unsigned element) const {
    switch (data) {
      case 0: return 33 * element;
      case 1: return 33 * element + 1;
      default: return 32 * element + (parity == 3 ? num_pe : 0);
    }
  }
  unsigned parity_offset(unsigned element) const {
    switch (parity) {
      case 0: return 33 * element + 32;
      case 1: return 33 * element;
      case 2: return 32 * num_pe + element;
      default: return element;
    }
  }
};

inline bool find_layout(Env& env, const PsumRams& rams, const GemmCase& gemm, unsigned bank, unsigned row,
                        PsumLayout& layout) {
  const unsigned num_pe = env.build.num_pe;
  std::vector<uint32_t> sums(num_pe, 0);
  for (unsigned p = 0; p < num_pe && p < gemm.n; ++p) {
    int32_t sum = 0;
    for (unsigned j = 0; j < env.build.pe_mults; ++j) {
      sum += static_cast<int32_t>(gemm.x[static_cast<size_t>(row) * gemm.k + j]) * gemm.w[static_cast<size_t>(j) * gemm.n + p];
    }
    sums[p] = static_cast<uint32_t>(sum);
  }
  const std::array<std::array<unsigned, 2>, 4> candidates{{{0, 0}, {1, 1}, {2, 2}, {2, 3}}};
  for (const auto& candidate : candidates) {
    PsumLayout trial{candidate[0], candidate[1], num_pe};
    bool same = true;
    for (unsigned p = 0; same && p < num_pe; ++p) {
      unsigned ones = 0;
      for (unsigned b = 0; same && b < 32; ++b) {
        bool want = (sums[p] >> b) & 1;
        ones += want;
        same = rams.bit(bank, row, trial.data_offset(p) + b, env) == want;
      }
      same = same && rams.bit(bank, row, trial.parity_offset(p), env) == (ones & 1);
    }
    if (same) {
      layout = trial;
      return true;
    }
  }
  return false;
}

struct Planted {
  std::set<uint64_t> psum;
  std::set<uint32_t> words;
};

// Flips bit 0 of the chosen elements of each watched bank row in the cycle
// after its first write, so the next read of the row by the accumulate step
// or the drain finds parity errors. Watching stops after the last wanted row
// or a few hundred cycles, so the rows that a retry writes again stay clean.
inline void plant_psum(Env& env, const PsumRams& rams, const GemmCase& gemm, const std::vector<unsigned>& rows,
                const std::vector<unsigned>& elements, Planted& planted,
                const std::function<void()>& each_cycle = nullptr) {
  std::array<std::vector<uint64_t>, 2> before;
  for (unsigned bank = 0; bank < 2; ++bank) {
    for (unsigned row = 0; row < kPsumRows; ++row) before[bank].push_back(env.sram.peek(rams.columns[bank][0], row));
  }
  std::set<unsigned> waiting(rows.begin(), rows.end());
  uint64_t start = env.now();
  uint64_t first = 0;
  PsumLayout layout;
  bool known = false;
  while (env.running() && !waiting.empty()) {
    if (env.now() - start > 400000 || (first && env.now() - first > 400)) break;
    env.cycle();
    if (each_cycle) each_cycle();
    for (unsigned bank = 0; bank < 2; ++bank) {
      for (auto row = waiting.begin(); row != waiting.end();) {
        if (env.sram.peek(rams.columns[bank][0], *row) == before[bank][*row]) {
          ++row;
          continue;
        }
        if (!known && !env.report().check(known = find_layout(env, rams, gemm, bank, *row, layout),
                                          "the first chunk's sums of row %u not found in bank %u", *row, bank)) {
          return;
        }
        for (unsigned element : elements) {
          rams.flip(bank, *row, layout.data_offset(element), env);
          planted.psum.insert(psum_address(bank, *row, element));
        }
        if (!first) first = env.now();
        row = waiting.erase(row);
      }
    }
  }
  env.report().check(!planted.psum.empty(), "no partial-sum row was written within the watch");
  if (!waiting.empty()) std::printf("  %zu watched rows were not written during the watch\n", waiting.size());
}

inline std::vector<unsigned> pick_elements(Env& env, unsigned count) {
  std::set<unsigned> chosen;
  while (chosen.size() < count) chosen.insert(env.random().below(env.build.num_pe));
  return {chosen.begin(), chosen.end()};
}

// Expected outcome of the faults of one attempt, each planted fault logged
// at most once, the first entry primary.
struct Outcome {
  uint32_t logged = 0;
  uint32_t dropped = 0;
  uint32_t lost = 0;
  std::vector<FaultEntry> log;
  size_t words = 0;
};

inline Outcome account(Env& env, const Job& job, const Planted& planted, uint32_t faults, uint32_t dropped,
                       uint32_t lost) {
  Outcome out;
  out.logged = env.read(kRegFaultCount) - faults;
  out.dropped = env.read(kRegFaultDropped) - dropped;
  out.lost = env.read(kRegFaultLost) - lost;
  out.log = entries_since(env, faults);
  std::printf("%zu parity errors and %zu double-bit words planted: %u logged, %u dropped, %u lost\n", planted.psum.size(),
              planted.words.size(), out.logged, out.dropped, out.lost);
  for (const FaultEntry& entry : out.log) print_entry(entry);
  env.report().check(out.logged >= 1, "nothing logged");
  env.report().check_eq(out.lost, out.logged > 16 ? out.logged - 16 : 0, "FAULT_LOST against FAULT_COUNT");

  std::set<uint64_t> seen_psum;
  std::set<uint64_t> seen_words;
  for (size_t i = 0; i < out.log.size(); ++i) {
    const FaultEntry& entry = out.log[i];
    bool psum = entry.code == kEvPsumParity && entry.unit == kUnitAccum && planted.psum.count(entry.address);
    bool word = entry.code == kEvEccDouble && entry.unit == kUnitArray && planted.words.count(entry.address);
    bool fresh = psum ? seen_psum.insert(entry.address).second : seen_words.insert(entry.address).second;
    bool ok = entry.valid && (psum || word) && fresh && entry.fault_class == 2 && entry.attempt == 1 && entry.job == job.tag;
    if (out.logged <= 16 && i == 0) ok = ok && !entry.secondary;
    env.report().check(ok, "log entry %zu is not a planted fault of attempt 1 reported once", i);
  }
  out.words = seen_words.size();
  if (out.logged <= 16) {
    env.report().check(seen_psum.size() + out.dropped <= planted.psum.size(), "%zu parity faults logged and %u dropped of %zu planted",
                       seen_psum.size(), out.dropped, planted.psum.size());
  }
  return out;
}

// The first logged fault starts the drain. A drop or more than eight words
// leave the rewrite incomplete and the job fails with no retry.
inline void expect_result(Env& env, const Job& job, const Outcome& out, const char* what) {
  if (out.log.empty() || out.logged > 16) return;
  const FaultEntry& head = out.log.front();
  bool complete = out.dropped == 0 && out.words <= 8;
  if (!complete) env.model.set_retry_limit(0);
  size_t first = env.results.size();
  run_model_with(env, job.slot, {0, index_of(job, kOpGemm), head.code, head.unit, head.address});
  env.model.set_retry_limit(2);
  if (env.report().check(env.results.size() == first + 1, "%s: one job retired by the model", what)) {
    env.report().check_eq(env.results[first].status, complete ? kStatusOk : kStatusFailed, what);
    env.report().check_eq(env.results[first].retries, complete ? 1 : 0, what);
  }
  env.compare_memory();
  check_counters(env);
  env.check_quiet();
}

struct PsumBench {
  Layout layout;
  PsumRams rams;
  SpadRams spad;
  explicit PsumBench(Env& env) : rams(env), spad(env) {}

  bool ready(Env& env) {
    env.report().check(env.sram_problem.empty(), "%s", env.sram_problem.c_str());
    env.report().check(rams.complete(env.build), "RAM models of both partial-sum banks found");
    env.report().check(spad.complete(), "RAM models of every scratchpad bank found");
    return env.sram_problem.empty() && rams.complete(env.build) && spad.complete();
  }
};

// Two N-tiles of two K chunks. The requantizer drains the first tile's bank
// while the second chunk of the next tile reads the other bank, so the
// accumulator can find two parity faults in one cycle and more than it holds
// in a few. The second bank's rows are planted after their first write, and
// the rows of the first bank from drain_gap past the output rows written,
// once the second bank is full. Whether the drain still
// runs then is not fixed, so the outcome is checked as it comes. Planting
// from second_from in the second bank, and double-bit errors in the second
// chunk's activation words of ecc_rows rows from ecc_first once the second
// bank is full, lets the stream's faults arrive with both of the
// accumulator's.
inline Outcome overlap_job(Env& env, PsumBench& bench, uint32_t tag, unsigned second_from, unsigned drain_gap,
                           unsigned ecc_first, unsigned ecc_rows) {
  unsigned unit = gemm_unit(env.build);
  GemmCase gemm = make_gemm(env, kPsumRows, 2 * unit, 2 * env.build.num_pe);
  Job job = gemm_job(env, bench.layout, tag, {gemm});
  const PlacedGemm& placed = job.gemms.front();
  uint32_t faults = env.read(kRegFaultCount);
  env.write(kRegFaultAck, faults);
  uint32_t lost = env.read(kRegFaultLost);
  uint32_t dropped = env.read(kRegFaultDropped);

  auto row_image = [&](unsigned bank, unsigned row) {
    std::vector<uint64_t> words;
    for (size_t column : bench.rams.columns[bank]) words.push_back(env.sram.peek(column, row));
    return words;
  };
  auto output_word = [&](unsigned row) {
    uint32_t address = placed.fields.y_addr + row * placed.fields.y_pitch;
    return env.sram.peek(bench.spad.instance(address, 0), SpadRams::word(address)) ^
           (env.sram.peek(bench.spad.instance(address, 1), SpadRams::word(address)) << 1);
  };
  std::array<std::vector<std::vector<uint64_t>>, 2> last;
  std::array<std::vector<unsigned>, 2> writes;
  for (unsigned bank = 0; bank < 2; ++bank) {
    for (unsigned row = 0; row < kPsumRows; ++row) last[bank].push_back(row_image(bank, row));
    writes[bank].assign(kPsumRows, 0);
  }
  std::vector<uint64_t> outputs;
  for (unsigned row = 0; row < kPsumRows; ++row) outputs.push_back(output_word(row));
  env.ring_doorbell();

  Planted planted;
  PsumLayout layout;
  bool known = false;
  int first_bank = -1;
  bool first_done = false;
  unsigned element = env.random().below(env.build.num_pe);
  uint64_t start = env.now();
  auto plant = [&](unsigned bank, unsigned row) {
    bench.rams.flip(bank, row, layout.data_offset(element), env);
    planted.psum.insert(psum_address(bank, row, element));
    last[bank][row] = row_image(bank, row);
  };
  while (env.running() && !env.dut()->irq_fault && env.now() - start < 400000) {
    env.cycle();
    for (unsigned bank = 0; bank < 2; ++bank) {
      for (unsigned row = 0; row < kPsumRows; ++row) {
        std::vector<uint64_t> image = row_image(bank, row);
        if (image == last[bank][row]) continue;
        last[bank][row] = image;
        ++writes[bank][row];
        if (first_bank < 0) first_bank = static_cast<int>(bank);
        if (!known && !env.report().check(known = find_layout(env, bench.rams, gemm, bank, row, layout),
                                          "the first chunk's sums of row %u not found in bank %u", row, bank)) {
          return {};
        }
        if (static_cast<int>(bank) != first_bank && writes[bank][row] == 1 && row >= second_from) plant(bank, row);
      }
    }
    if (first_bank < 0 || first_done) continue;
    unsigned other = 1 - static_cast<unsigned>(first_bank);
    if (std::count(writes[other].begin(), writes[other].end(), 0u) != 0) continue;
    first_done = true;
    unsigned drained = 0;
    for (unsigned row = 0; row < kPsumRows; ++row) {
      if (output_word(row) != outputs[row]) drained = row + 1;
    }
    std::printf("second bank full at cycle %" PRIu64 " with %u output rows of the first written\n", env.now(), drained);
    for (unsigned row = drained + drain_gap; row < kPsumRows; ++row) plant(static_cast<unsigned>(first_bank), row);
    for (unsigned row = ecc_first; row < ecc_first + ecc_rows; ++row) {
      uint32_t word = placed.fields.x_addr + row * placed.fields.x_pitch + env.build.pe_mults;
      bench.spad.flip_double(word);
      planted.words.insert(word);
    }
  }
  env.report().check(first_done, "the second bank was not filled before the first fault");
  env.wait_idle(400000);

  Outcome out = account(env, job, planted, faults, dropped, lost);
  expect_result(env, job, out, "job after two read streams");
  return out;
}

}  // namespace fault
}  // namespace smn

#endif
