#ifndef SMN_FAULT_ENV_H
#define SMN_FAULT_ENV_H

#include <algorithm>
#include <cinttypes>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "smn_env.h"
#include "smn_regs.h"

namespace smn {
namespace fault {

// cycles from a fault's cause to its log entry, and from the entry until no
// AXI transaction is outstanding
constexpr uint64_t kRecoveryBound = 2000;

struct Layout {
  Allocator progs{kProgBase};
  Allocator inputs{kInputBase};
  Allocator weights{kWeightBase};
  Allocator outputs{kOutputBase};
};

struct Job {
  unsigned slot = 0;
  uint32_t tag = 0;
  uint64_t prog = 0;
  uint64_t mask = 0;
  unsigned seq = 0;
  std::vector<Instr> program;
  std::vector<PlacedGemm> gemms;
  uint64_t prog_end() const { return prog + program.size() * kInstrBytes; }
};

inline unsigned gemm_unit(const Build& build) {
  unsigned unit = 32;
  while (unit % build.num_pe || unit % build.pe_mults) unit += 32;
  return unit;
}

inline uint64_t instr_memory(const Instr& instr) {
  return instr.word[1] | (static_cast<uint64_t>(instr.word[2] & 0xff) << 32);
}

inline uint64_t block_bytes(const Build& build, unsigned k) { return 32ull + weight_payload_bytes(build, k); }

inline uint64_t y_bytes(const PlacedGemm& placed) {
  return static_cast<uint64_t>(placed.gemm.seq) * placed.y_pitch_mem;
}

inline int index_of(const Job& job, uint8_t opcode, int nth = 0) {
  for (size_t i = 0; i < job.program.size(); ++i) {
    if ((job.program[i].word[0] & 0xff) == opcode && nth-- == 0) return static_cast<int>(i);
  }
  return -1;
}

inline void bring_up(Env& env, unsigned ring_size = 16) {
  env.reset(8);
  env.report().check_eq(env.read(kRegId), SMN_ID_VALUE, "ID");
  env.wait_sweep();
  env.setup_ring(kRingBase, ring_size);
}

inline Job queue_program(Env& env, Layout& layout, uint32_t tag, unsigned seq, const std::vector<Instr>& program) {
  Job job;
  job.tag = tag;
  job.seq = seq;
  job.program = program;
  job.prog = layout.progs.take(program.size() * kInstrBytes, 64);
  job.mask = layout.progs.take(64, 64);
  write_program(env.both, job.prog, program);
  write_mask_all(env.both, job.mask, seq);
  Descriptor desc;
  desc.tag = tag;
  desc.prog = job.prog;
  desc.prog_len = static_cast<unsigned>(program.size());
  desc.mask = job.mask;
  desc.seq = seq;
  job.slot = env.queue_job(desc);
  return job;
}

inline GemmCase make_gemm(Env& env, unsigned seq, unsigned k, unsigned n, unsigned blocks_per_stage = 0) {
  GemmCase c = random_gemm(env.random(), seq, k, n, false, false);
  c.blocks_per_stage = blocks_per_stage ? blocks_per_stage : 1 + env.random().below(2);
  return c;
}

// LOAD, GEMM and STORE of each case, each from its own scratchpad base, then END
inline Job gemm_job(Env& env, Layout& layout, uint32_t tag, const std::vector<GemmCase>& cases,
                    const std::vector<uint32_t>& bases = {}) {
  std::vector<Instr> program;
  std::vector<PlacedGemm> placed;
  for (size_t i = 0; i < cases.size(); ++i) {
    uint32_t base = i < bases.size() ? bases[i] : kSpadActBase;
    placed.push_back(place_gemm(env.build, env.both, layout.inputs, layout.weights, layout.outputs, cases[i], base,
                                program));
  }
  program.push_back(instr_end());
  Job job = queue_program(env, layout, tag, cases.front().seq, program);
  job.gemms = placed;
  return job;
}

// cycles until done() holds, failing the run after limit cycles
inline bool run_until(Env& env, const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t start = env.now();
  while (env.running() && !done()) {
    if (env.now() - start >= limit) {
      env.report().fail("%s: not within %" PRIu64 " cycles (cycle %" PRIu64 ")", what, limit, env.now());
      return false;
    }
    env.cycle();
  }
  return done();
}

inline std::vector<FaultEntry> entries_since(Env& env, uint32_t count_before) {
  uint32_t count = env.read(kRegFaultCount);
  std::vector<FaultEntry> entries;
  uint32_t first = std::max(count_before, count > 16 ? count - 16 : 0u);
  for (uint32_t n = first; n < count; ++n) entries.push_back(env.read_fault(n));
  return entries;
}

inline void print_entry(const FaultEntry& entry) {
  std::printf("  logged: code 0x%02x unit %u class %u%s attempt %u address 0x%" PRIx64 " job 0x%x\n", entry.code,
              entry.unit, entry.fault_class, entry.secondary ? " secondary" : "", entry.attempt, entry.address, entry.job);
}

struct Expected {
  uint8_t code = 0;
  uint8_t unit = 0;
  uint64_t address = 0;
  bool secondary = false;
  uint8_t attempt = 1;
  uint32_t job = 0;
};

inline bool match_entry(Env& env, const FaultEntry& got, const Expected& want, const char* what) {
  bool same = got.valid && got.code == want.code && got.unit == want.unit && got.fault_class == class_of(want.code) &&
              got.address == want.address && got.secondary == want.secondary && got.attempt == want.attempt &&
              got.job == want.job;
  return env.report().check(same,
                            "%s: got valid %d code 0x%02x unit %u class %u secondary %d attempt %u address 0x%" PRIx64
                            " job 0x%x, expected code 0x%02x unit %u class %u secondary %d attempt %u address 0x%" PRIx64
                            " job 0x%x",
                            what, got.valid, got.code, got.unit, got.fault_class, got.secondary, got.attempt, got.address,
                            got.job, want.code, want.unit, class_of(want.code), want.secondary, want.attempt,
                            want.address, want.job);
}

// the log entries since count_before, in order, against a list
inline bool expect_entries(Env& env, uint32_t count_before, const std::vector<Expected>& wanted, const char* what) {
  std::vector<FaultEntry> got = entries_since(env, count_before);
  bool ok = env.report().check(got.size() == wanted.size(), "%s: %zu log entries, expected %zu", what, got.size(),
                               wanted.size());
  for (size_t i = 0; ok && i < got.size(); ++i) {
    std::string label = std::string(what) + ", entry " + std::to_string(i);
    ok = match_entry(env, got[i], wanted[i], label.c_str());
  }
  if (!ok) {
    for (const FaultEntry& entry : got) print_entry(entry);
  }
  return ok;
}

// the model's run of the queued jobs, with one fault injected into the job in slot
inline void run_model_with(Env& env, unsigned slot, const Injection& injection) {
  env.run_model([&](unsigned job_slot) {
    JobScript script;
    if (job_slot == slot) script.injections.push_back(injection);
    return script;
  });
}

// the registers the model keeps, less the fault log
inline void check_counters(Env& env) {
  env.report().check_eq(env.read(kRegRingHead), env.model.ring_head(), "RING_HEAD");
  env.report().check_eq(env.read(kRegLastStatus), env.model.last_status(), "LAST_STATUS");
  env.report().check_eq(env.read(kRegLastTag), env.model.last_tag(), "LAST_TAG");
  env.report().check_eq(env.read(kRegJobsDone), env.model.jobs_done(), "JOBS_DONE");
  uint32_t sat = env.read(kRegSatTotal);
  if (env.model.sat_total_exact()) {
    env.report().check_eq(sat, env.model.sat_total(), "SAT_TOTAL");
  } else {
    env.report().check(sat >= env.model.sat_total(), "SAT_TOTAL %u below the completed attempts' %u", sat,
                       env.model.sat_total());
  }
}

inline void finish_checks(Env& env) {
  env.compare_memory();
  env.check_registers();
  env.check_quiet();
}

// The port is quiet within the bound of every fault interrupt. A fault
// that raises the interrupt again during a drain opens a window of its own,
// and the earlier one ends with it.
inline void check_windows(Env& env, uint64_t bound) {
  const auto& windows = env.fault_windows;
  for (size_t i = 0; i < windows.size(); ++i) {
    uint64_t quiet = 0;
    for (size_t j = i; j < windows.size() && !quiet; ++j) quiet = windows[j].quiet;
    env.report().check(quiet != 0 && quiet - windows[i].posted <= bound,
                       "port not quiet within %" PRIu64 " cycles of the fault posted at %" PRIu64 " (quiet at %" PRIu64 ")",
                       bound, windows[i].posted, quiet);
  }
}

inline void clear_fault_irq(Env& env) {
  if (env.dut()->irq_fault) env.write(kRegIrqStatus, SMN_IRQ_FAULT);
}

// The RAM models of the scratchpad by group, bank and column, and of the
// parameter store. A scratchpad word is spread over the two columns of its
// bank, each holding part of the 72-bit code word at the bank row.
class SpadRams {
 public:
  explicit SpadRams(Env& env) : env_(env) {
    banks_.assign(64, {kNone, kNone});
    param_ = {kNone, kNone};
    const auto& instances = env.sram.instances();
    for (size_t i = 0; i < instances.size(); ++i) {
      if (!instances[i].macro) continue;
      const std::string& name = instances[i].name;
      int col = number_after(name, "g_col[");
      if (col < 0 || col > 1) continue;
      if (name.find("u_param_bank") != std::string::npos) {
        param_[col] = i;
        continue;
      }
      int group = number_after(name, "g_group[");
      int bank = number_after(name, "g_bank[");
      if (group < 0 || group > 7 || bank < 0 || bank > 7) continue;
      banks_[group * 8 + bank][col] = i;
    }
  }

  bool complete() const {
    for (const auto& bank : banks_) {
      if (bank[0] == kNone || bank[1] == kNone) return false;
    }
    return param_[0] != kNone && param_[1] != kNone;
  }

  size_t instance(uint32_t address, unsigned col) const {
    if (address >= kSpadParamBase) return param_[col];
    return banks_[((address >> 17) & 7) * 8 + ((address >> 3) & 7)][col];
  }

  static unsigned word(uint32_t address) {
    if (address >= kSpadParamBase) return (address - kSpadParamBase) >> 3;
    return (address >> 6) & 0x7ff;
  }

  // scratchpad address of a RAM word, or kNoAddress for another RAM
  uint32_t address_of(size_t instance, unsigned word) const {
    for (unsigned index = 0; index < 64; ++index) {
      if (banks_[index][0] == instance || banks_[index][1] == instance) {
        return ((index / 8) << 17) | (word << 6) | ((index % 8) << 3);
      }
    }
    if (param_[0] == instance || param_[1] == instance) return kSpadParamBase + 8 * word;
    return kNoAddress;
  }

  std::vector<size_t> group_instances(unsigned group) const {
    std::vector<size_t> list;
    for (unsigned bank = 0; bank < 8; ++bank) {
      list.push_back(banks_[group * 8 + bank][0]);
      list.push_back(banks_[group * 8 + bank][1]);
    }
    return list;
  }

  // two bits of one column make a double-bit error, one bit a single-bit error
  void flip(uint32_t address, unsigned col, unsigned bit) {
    env_.sram.flip(instance(address, col), word(address), bit);
  }

  void flip_double(uint32_t address) {
    unsigned first = env_.random().below(kCodeBits);
    unsigned second = (first + 1 + env_.random().below(kCodeBits - 1)) % kCodeBits;
    unsigned col = env_.random().below(2);
    flip(address, col, first);
    flip(address, col, second);
  }

  void flip_single(uint32_t address) { flip(address, env_.random().below(2), env_.random().below(kCodeBits)); }

  std::vector<uint64_t> read_words(const std::vector<size_t>& instances) {
    std::vector<uint64_t> words;
    for (size_t instance : instances) {
      for (unsigned w = 0; w < env_.build.spad_depth; ++w) words.push_back(env_.sram.peek(instance, w));
    }
    return words;
  }

  // A LOAD of 32 bytes with no zero byte must change exactly the eight RAM
  // words that this map gives for its four scratchpad words.
  bool check_map(Layout& layout, uint32_t address) {
    if (!env_.report().check(env_.sram_problem.empty(), "%s", env_.sram_problem.c_str())) return false;
    if (!env_.report().check(complete(), "RAM models of every scratchpad bank and the parameter store found")) return false;
    std::vector<uint8_t> row(32);
    for (auto& byte : row) byte = static_cast<uint8_t>(1 + env_.random().below(255));
    uint64_t source = layout.inputs.take(32);
    env_.poke(source, row.data(), row.size());
    std::vector<size_t> watched;
    for (unsigned lane = 0; lane < 4; ++lane) {
      watched.push_back(instance(address + 8 * lane, 0));
      watched.push_back(instance(address + 8 * lane, 1));
    }
    unsigned group = (address >> 17) & 7;
    std::vector<size_t> all = group_instances(group);
    auto before = read_words(all);
    queue_program(env_, layout, 0x7ffe, 8, {instr_load(source, address, 32, 1, 32, 32), instr_end()});
    env_.ring_doorbell();
    env_.wait_idle(100000);
    env_.run_model();
    auto after = read_words(all);
    std::set<std::pair<size_t, unsigned>> changed;
    for (size_t i = 0; i < all.size(); ++i) {
      for (unsigned w = 0; w < env_.build.spad_depth; ++w) {
        size_t at = i * env_.build.spad_depth + w;
        if (before[at] != after[at]) changed.insert({all[i], w});
      }
    }
    std::set<std::pair<size_t, unsigned>> expected;
    for (size_t instance : watched) expected.insert({instance, word(address)});
    return env_.report().check(changed == expected,
                               "scratchpad word map: a LOAD to 0x%x changed %zu RAM words, the map gives %zu", address,
                               changed.size(), expected.size());
  }

  static constexpr uint32_t kNoAddress = 0xffffffffu;

 private:
  static constexpr size_t kNone = static_cast<size_t>(-1);
  // Flips stay in the low bits of a column, which hold code word bits
  // however the 72 bits are split over the two 39-bit columns.
  static constexpr unsigned kCodeBits = 32;

  static int number_after(const std::string& name, const char* key) {
    size_t at = name.find(key);
    if (at == std::string::npos) return -1;
    return std::atoi(name.c_str() + at + std::string(key).size());
  }

  Env& env_;
  std::vector<std::array<size_t, 2>> banks_;
  std::array<size_t, 2> param_;
};

}  // namespace fault
}  // namespace smn

#endif
