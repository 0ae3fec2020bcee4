#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "smn_cases.h"
#include "smn_fault_env.h"

namespace smn {
namespace {

using namespace fault;

enum Reader { kReadSoftmax, kReadLayernorm, kReadActivation, kReadResidual };

const char* reader_name(Reader reader) {
  switch (reader) {
    case kReadSoftmax:
      return "softmax rows";
    case kReadLayernorm:
      return "layer-norm rows";
    case kReadActivation:
      return "X of a GEMM";
    default:
      return "residual of a GEMM";
  }
}

Instr load_random(Env& env, Layout& layout, uint32_t spad, unsigned rows, unsigned row_bytes) {
  std::vector<uint8_t> data(static_cast<size_t>(rows) * row_bytes);
  for (auto& byte : data) byte = static_cast<uint8_t>(env.random().next());
  uint64_t source = layout.inputs.take(data.size());
  env.poke(source, data.data(), data.size());
  return instr_load(source, spad, row_bytes, rows, row_bytes, row_bytes);
}

int index_of_opcode(const std::vector<Instr>& program, uint8_t opcode) {
  for (size_t i = 0; i < program.size(); ++i) {
    if ((program[i].word[0] & 0xff) == opcode) return static_cast<int>(i);
  }
  return 0;
}

uint64_t load_bytes(const Instr& load) { return static_cast<uint64_t>(load.word[4] >> 16) * (load.word[4] & 0xffff); }

bool loaded(Env& env, const Instr& load) {
  uint64_t low = instr_memory(load);
  return env.mem.beat_cycles(low, low + load_bytes(load)).size() >= load_bytes(load) / kBeatBytes;
}

// Pattern 0 fills the last request of one row and the first of the next,
// or the first request of two rows that are read one after the other.
// Pattern 1 puts one word into each request of two rows, or into six rows,
// so that the requests behind the first bad one are in the bank pipeline
// when the abort comes.
std::vector<uint32_t> plant_words(Env& env, uint32_t base, unsigned pitch, unsigned row_bytes, unsigned request_bytes,
                                  unsigned row, unsigned pattern, bool by_row) {
  std::vector<uint32_t> words;
  uint32_t start = base + row * pitch;
  if (by_row) {
    unsigned column = 8 * env.random().below(request_bytes / 8);
    unsigned count = pattern == 0 ? 2 : 6;
    for (unsigned i = 0; i < count; ++i) {
      uint32_t at = start + i * pitch;
      if (pattern == 0) {
        for (unsigned word = 0; word < std::min(4u, request_bytes / 8); ++word) words.push_back(at + 8 * word);
      } else {
        words.push_back(at + column);
      }
    }
    return words;
  }
  if (pattern == 0) {
    for (unsigned word = 0; word < 4; ++word) words.push_back(start + row_bytes - 32 + 8 * word);
    for (unsigned word = 0; word < 4; ++word) words.push_back(start + pitch + 8 * word);
    return words;
  }
  for (unsigned offset = 0; offset < 2 * row_bytes && words.size() < 8; offset += request_bytes) {
    uint32_t request = start + offset / row_bytes * pitch + offset % row_bytes;
    words.push_back(request + 8 * env.random().below(request_bytes / 8));
  }
  return words;
}

// Each logged entry is a planted word, logged once, the first as the primary
// fault and the rest as secondary ones. The request that raised the first
// fault was granted, so every planted word of its window is logged. The
// requantizer's residual windows are not aligned to the rows, so a window
// of 0 leaves that check out.
unsigned check_log(Env& env, uint32_t faults, const std::vector<uint32_t>& words, uint32_t base, unsigned window,
                   uint8_t unit, uint32_t tag, const char* what) {
  std::vector<FaultEntry> log = entries_since(env, faults);
  std::set<uint32_t> seen;
  bool ok = env.report().check(!log.empty(), "%s: nothing logged", what);
  for (size_t i = 0; i < log.size(); ++i) {
    const FaultEntry& entry = log[i];
    uint32_t address = static_cast<uint32_t>(entry.address);
    ok = env.report().check(entry.code == kEvEccDouble && entry.unit == unit && entry.job == tag && entry.attempt == 1 &&
                                entry.secondary == (i != 0),
                            "%s: entry %zu (code 0x%02x unit %u attempt %u) is not the %s report of a planted word", what,
                            i, entry.code, entry.unit, entry.attempt, i == 0 ? "primary" : "secondary") &&
         ok;
    ok = env.report().check(std::find(words.begin(), words.end(), address) != words.end(),
                            "%s: 0x%x logged but not planted", what, address) &&
         ok;
    ok = env.report().check(seen.insert(address).second, "%s: 0x%x logged twice", what, address) && ok;
  }
  if (!log.empty() && window) {
    uint32_t first = static_cast<uint32_t>(log.front().address);
    for (uint32_t word : words) {
      if ((word - base) / window != (first - base) / window) continue;
      ok = env.report().check(seen.count(word) != 0, "%s: 0x%x, in the request of the first fault 0x%x, not logged", what,
                              word, first) &&
           ok;
    }
  }
  if (!ok) {
    for (const FaultEntry& entry : log) print_entry(entry);
  }
  return static_cast<unsigned>(log.size());
}

void run_reader(Env& env, Layout& layout, SpadRams& rams, Reader reader, unsigned pattern, uint32_t tag,
                uint32_t base, uint64_t exp_mem, uint64_t norm_mem) {
  const unsigned hidden = 128;
  std::vector<Instr> program;
  Job job;
  uint8_t unit = 0;
  uint8_t opcode = 0;
  Instr source_load;
  uint64_t held_low = 0;
  uint64_t held_high = 0;
  uint32_t plant_base = 0;
  unsigned pitch = 0;
  unsigned row_bytes = 0;
  unsigned request_bytes = 32;
  unsigned rows = 0;
  bool by_row = false;

  if (reader == kReadSoftmax || reader == kReadLayernorm) {
    bool softmax = reader == kReadSoftmax;
    uint32_t src = base;
    uint32_t dst = base + 0x2000;
    unsigned seq = softmax ? 128 : 16 + env.random().below(17);
    rows = softmax ? 16 + env.random().below(17) : seq;
    row_bytes = softmax ? 128 : hidden;
    source_load = load_random(env, layout, src, rows, row_bytes);
    Instr dst_load = load_random(env, layout, dst, rows, row_bytes);
    if (softmax) {
      program = {instr_load_param(exp_mem, kParamExp, 256), source_load, dst_load,
                 instr_softmax(src, dst, row_bytes, row_bytes, rows)};
    } else {
      LayernormFields fields{src, dst, kParamFree, kParamFree + hidden, hidden, hidden, 32 + env.random().below(3), 0};
      program = {instr_load_param(norm_mem, kParamFree, 2 * hidden), source_load, dst_load, instr_layernorm(fields)};
    }
    uint64_t out = layout.outputs.take(static_cast<uint64_t>(rows) * row_bytes);
    program.push_back(instr_store(out, dst, row_bytes, rows, row_bytes, row_bytes));
    program.push_back(instr_end());
    job = queue_program(env, layout, tag, seq, program);
    Descriptor desc;
    desc.tag = tag;
    desc.prog = job.prog;
    desc.prog_len = static_cast<unsigned>(program.size());
    desc.mask = job.mask;
    desc.seq = seq;
    desc.hidden = softmax ? 64 : hidden;
    desc.heads = 1;
    auto words = desc.words();
    for (unsigned i = 0; i < 8; ++i) env.poke32(env.slot_address(job.slot) + 4 * i, words[i]);
    held_low = instr_memory(dst_load);
    held_high = held_low + load_bytes(dst_load);
    unit = softmax ? kUnitSoftmax : kUnitLayernorm;
    opcode = softmax ? kOpSoftmax : kOpLayernorm;
    plant_base = src;
    pitch = row_bytes;
    request_bytes = softmax ? 32 : 64;
  } else {
    bool residual = reader == kReadResidual;
    unsigned gemm = gemm_unit(env.build);
    unsigned seq = 16 + env.random().below(17);
    GemmCase c = random_gemm(env.random(), seq, 2 * gemm, gemm, false, residual);
    c.blocks_per_stage = 1;
    PlacedGemm placed = place_gemm(env.build, env.both, layout.inputs, layout.weights, layout.outputs, c, base, program);

    // a LOAD into Y holds the GEMM back until the words are planted, since
    // the array would otherwise fetch the first X rows ahead of the weights
    unsigned y_bytes = seq * placed.fields.y_pitch;
    Instr y_load = load_random(env, layout, placed.fields.y_addr, 1, y_bytes);
    program.insert(program.begin() + index_of_opcode(program, kOpGemm), y_load);
    program.push_back(instr_end());
    job = queue_program(env, layout, tag, seq, program);
    job.gemms = {placed};
    source_load = program[residual ? 1 : 0];
    held_low = instr_memory(y_load);
    held_high = held_low + y_bytes;
    unit = residual ? kUnitRequant : kUnitArray;
    opcode = kOpGemm;
    rows = seq;
    if (residual) {
      plant_base = placed.fields.res_addr;
      pitch = placed.fields.y_pitch;
      row_bytes = c.n;
      request_bytes = 0;
    } else {
      // with its lane enables the array reads a row's words of one K chunk at a time
      plant_base = placed.fields.x_addr;
      pitch = placed.fields.x_pitch;
      row_bytes = 32;
      request_bytes = std::min(32u, env.build.pe_mults);
    }
    by_row = true;
  }

  unsigned span = by_row ? (pattern == 0 ? 2 : 6) : 2;
  unsigned row = env.random().below(rows - span + 1);
  std::vector<uint32_t> words =
      plant_words(env, plant_base, pitch, row_bytes, request_bytes ? request_bytes : 32, row, pattern, by_row);

  env.mem.hold_rules.push_back({false, held_low, held_high, 1, -1});
  uint32_t faults = env.read(kRegFaultCount);
  uint32_t dropped = env.read(kRegFaultDropped);
  env.ring_doorbell();
  run_until(env, [&] { return loaded(env, source_load); }, 400000, "source rows loaded");
  env.idle(100);
  for (uint32_t word : words) rams.flip_double(word);
  env.mem.hold_rules.clear();
  env.mem.release_held();
  env.wait_idle(400000);
  env.idle(200);

  std::string what = std::string(reader_name(reader)) + ", pattern " + std::to_string(pattern);
  std::printf("%s: %zu double-bit errors from 0x%05x\n", what.c_str(), words.size(), words.front());
  unsigned logged = check_log(env, faults, words, plant_base, request_bytes, unit, tag, what.c_str());
  std::printf("%s: %u of them logged\n", what.c_str(), logged);
  env.report().check_eq(env.read(kRegFaultDropped) - dropped, 0, "FAULT_DROPPED after double-bit errors only");
  env.write(kRegFaultAck, env.read(kRegFaultCount));

  std::vector<FaultEntry> log = entries_since(env, faults);
  if (log.empty()) return;
  uint32_t first = static_cast<uint32_t>(log.front().address);
  size_t results = env.results.size();
  run_model_with(env, job.slot, {0, index_of(job, opcode), kEvEccDouble, unit, first});
  if (env.results.size() == results + 1) {
    env.report().check_eq(env.results[results].status, kStatusOk, what.c_str());
    env.report().check_eq(env.results[results].retries, 1, what.c_str());
  }
}

// Double-bit errors in the rows of every reader that the scratchpad
// reports for: softmax, layer norm, the array's activation stream and the
// requantizer's residual read. The abort that the first error raises meets
// the reader with later requests granted and in the bank pipeline.
void test_event_reads(Env& env) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;
  env.model.build_all_steps();
  env.mem.log_beats(true);
  env.write(kRegAxiTimeout, 50000);
  std::vector<uint8_t> table = exp_table();
  uint64_t exp_mem = layout.inputs.take(table.size());
  env.poke(exp_mem, table.data(), table.size());
  std::vector<uint8_t> norms(256);
  for (auto& byte : norms) byte = static_cast<uint8_t>(env.random().next());
  uint64_t norm_mem = layout.inputs.take(norms.size());
  env.poke(norm_mem, norms.data(), norms.size());

  uint32_t tag = 0x3a000;
  unsigned round = 0;
  for (Reader reader : {kReadSoftmax, kReadLayernorm, kReadActivation, kReadResidual}) {
    // the abort meets a different point of the reader's bursts in each row
    for (unsigned pass = 0; pass < 4 && env.running(); ++pass) {
      uint32_t base = kSpadActBase + 0x20000 * (round % 6);
      run_reader(env, layout, rams, reader, pass == 0 ? 0 : 1, tag++, base, exp_mem, norm_mem);
      ++round;
    }
  }
  finish_checks(env);
}

const CaseEntry kEventReads("event_reads", test_event_reads);

}  // namespace
}  // namespace smn
