#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <set>
#include <vector>

#include "smn_cases.h"
#include "smn_fault_env.h"
#include "smn_grants.h"
#include "smn_trace.h"

namespace smn {
namespace {

using namespace fault;

uint64_t instr_rows_bytes(const Instr& instr) { return static_cast<uint64_t>(instr.word[4] >> 16) * (instr.word[4] & 0xffff); }

// random rows in memory, packed, and their LOAD
Instr load_random(Env& env, Layout& layout, uint32_t spad, unsigned rows, unsigned row_bytes, unsigned pitch) {
  std::vector<uint8_t> data(static_cast<size_t>(rows) * row_bytes);
  for (auto& byte : data) byte = static_cast<uint8_t>(env.random().next());
  uint64_t source = layout.inputs.take(data.size());
  env.poke(source, data.data(), data.size());
  return instr_load(source, spad, row_bytes, rows, row_bytes, pitch);
}

Job queue_sized(Env& env, Layout& layout, uint32_t tag, unsigned seq, unsigned hidden, unsigned heads,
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

bool loaded(Env& env, const Instr& load) {
  uint64_t low = instr_memory(load);
  return env.mem.beat_cycles(low, low + instr_rows_bytes(load)).size() >= instr_rows_bytes(load) / kBeatBytes;
}

// ARRAY_BUSY has risen and then stood still for a while, so the step on the
// array has taken its last row
bool wait_array_done(Env& env, uint32_t before, uint64_t still, uint64_t limit) {
  uint64_t start = env.now();
  uint32_t last = env.read(kRegArrayBusy);
  uint64_t since = env.now();
  while (env.running() && env.now() - start < limit) {
    env.idle(32);
    uint32_t busy = env.read(kRegArrayBusy);
    if (busy != last) {
      last = busy;
      since = env.now();
    } else if (busy != before && env.now() - since >= still) {
      return true;
    }
  }
  return env.report().check(false, "the array step did not end within %" PRIu64 " cycles", limit);
}

// a fault of one planted word: primary and first, and any later entry a
// secondary report of the same word
bool expect_word(Env& env, uint32_t faults, uint8_t unit, uint32_t word, uint32_t tag, const char* what) {
  std::vector<FaultEntry> got = entries_since(env, faults);
  if (!env.report().check(!got.empty(), "%s: nothing logged", what)) return false;
  bool ok = match_entry(env, got[0], {kEvEccDouble, unit, word, false, 1, tag}, what);
  for (size_t i = 1; i < got.size(); ++i) {
    ok = env.report().check(got[i].code == kEvEccDouble && got[i].address == word && got[i].secondary && got[i].attempt == 1,
                            "%s: entry %zu is not a secondary report of the same word", what, i) && ok;
  }
  if (!ok || got.size() > 1) {
    for (const FaultEntry& entry : got) print_entry(entry);
  }
  return ok;
}

// spills

// A chunked layer whose spill gets an error response, on one STORE's write
// response or on a read beat of one LOAD that brings a spill back. The job is
// retried from instruction 0, matches the model and the direct computation,
// and leaves no transaction outstanding for the job after it.
void spill_fault(Env& env, bool write) {
  start(env);
  Images images;
  LayerShape shape;
  shape.seq = 24 + env.random().below(17);
  shape.hidden = 128;
  std::vector<unsigned> counts = head_counts(shape.hidden);
  shape.heads = counts[env.random().below(static_cast<uint32_t>(counts.size()))];
  shape.ffn = 256;
  LayerOptions options;
  options.spill = true;
  options.chunk = 8 + env.random().below(shape.seq / 2 - 7);
  if (shape.seq % options.chunk == 0) ++options.chunk;
  options.in_place_softmax = env.random().chance(50);
  LayerParams params = random_layer(env.random(), env.build, shape);
  LayerJob layer = layer_job(env, images, 0x34000, {params}, options, random_valid(env.random(), shape.seq));
  if (!env.report().check(layer.fits, "the chunks do not fit the build")) return;

  const std::vector<Instr>& program = layer.job.program;
  uint64_t out_low = layer.outputs[0];
  uint64_t out_high = out_low + static_cast<uint64_t>(shape.seq) * shape.hidden;
  std::vector<int> stores;
  std::vector<int> loads;
  uint64_t spill_low = ~0ull;
  uint64_t spill_high = 0;
  for (size_t i = 0; i < program.size(); ++i) {
    uint64_t address = instr_memory(program[i]);
    if ((program[i].word[0] & 0xff) == kOpStore && (address < out_low || address >= out_high)) {
      stores.push_back(static_cast<int>(i));
      spill_low = std::min(spill_low, address);
      spill_high = std::max(spill_high, address + instr_rows_bytes(program[i]));
    }
  }
  for (size_t i = 0; i < program.size(); ++i) {
    uint64_t address = instr_memory(program[i]);
    if ((program[i].word[0] & 0xff) == kOpLoad && address >= spill_low && address < spill_high) loads.push_back(static_cast<int>(i));
  }
  if (!env.report().check(stores.size() >= 2 && stores.size() == loads.size(), "%zu spill STOREs and %zu spill LOADs", stores.size(),
                          loads.size())) {
    return;
  }
  unsigned chunk = env.random().below(static_cast<uint32_t>(stores.size()));
  int target = write ? stores[chunk] : loads[chunk];
  uint64_t low = instr_memory(program[target]);
  uint64_t high = low + instr_rows_bytes(program[target]);
  if (write) {
    env.mem.error_rules.push_back({true, low, high, 3, -1, 2, 1});
  } else {
    env.mem.error_rules.push_back({false, low, high, 1, env.random().chance(50) ? 0 : -1, 2, 1});
  }
  std::printf("L %u, %u heads, chunks of %u rows; %s on the spill %s of chunk %u (instruction %d of %zu, 0x%" PRIx64 ")\n",
              shape.seq, shape.heads, options.chunk, write ? "SLVERR write response" : "SLVERR read beat", write ? "STORE" : "LOAD",
              chunk, target, program.size(), low);

  env.mem.log_beats(true);
  uint32_t faults = env.read(kRegFaultCount);
  env.ring_doorbell();
  env.wait_idle(8000000);
  env.report().check_eq(env.mem.outstanding(), 0, "AXI transactions outstanding after the layer job");
  if (!env.report().check(env.mem.errors.size() == 1, "%zu error responses given, expected 1", env.mem.errors.size())) return;
  const ErrorEvent error = env.mem.errors[0];
  uint8_t code = write ? kEvWrSlverr : kEvRdSlverr;
  expect_entries(env, faults, {{code, kUnitDma, error.address, false, 1, layer.job.tag}}, "error response on a spill");
  if (!write) {
    std::vector<uint64_t> spill_writes;
    for (const WriteAddress& address : env.writes) {
      if (address.address >= spill_low && address.address < spill_high && address.cycle > error.cycle) spill_writes.push_back(address.cycle);
    }
    env.report().check(!spill_writes.empty(), "the retry wrote no spill again");
  }

  Layout layout{images.progs, images.inputs, images.weights, images.outputs};
  unsigned unit = gemm_unit(env.build);
  gemm_job(env, layout, 0x34001, {make_gemm(env, 24, 2 * unit, unit)});
  env.ring_doorbell();
  env.wait_idle(400000);

  run_model_with(env, layer.job.slot, {0, target, code, kUnitDma, error.address});
  if (env.report().check(env.results.size() == 2, "%zu jobs retired in the model", env.results.size())) {
    env.report().check_eq(env.results[0].status, kStatusOk, "status of the layer job");
    env.report().check_eq(env.results[0].retries, 1, "retries of the layer job");
    env.report().check_eq(env.results[1].status, kStatusOk, "status of the job after it");
  }
  finish(env);
  check_layer_outputs(env, layer);
  check_windows(env, kRecoveryBound);
}

void test_spill_write_error(Env& env) { spill_fault(env, true); }

void test_spill_read_error(Env& env) { spill_fault(env, false); }

// plain reads of attention operands

enum class Reader { kSoftmax, kQk, kAv };

// One double-bit error a job: in a score row after QK wrote it and before
// SOFTMAX reads it, in a K row before QK, or in a V row before AV. The
// reading unit logs the word, the drain rewrites it and the retry from
// instruction 0 matches the model.
void test_ecc_attention_reads(Env& env) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;
  env.model.build_all_steps();
  env.mem.log_beats(true);
  // the held LOAD waits for a whole QK
  env.write(kRegAxiTimeout, 50000);
  std::vector<uint8_t> table = exp_table();
  uint64_t exp_mem = layout.inputs.take(table.size());
  env.poke(exp_mem, table.data(), table.size());
  const unsigned dh = 64, pitch = 64;
  const char* names[] = {"score row read by SOFTMAX", "K row read by QK", "V row read by AV"};

  for (Reader reader : {Reader::kSoftmax, Reader::kQk, Reader::kAv}) {
    if (!env.running()) break;
    unsigned kind = static_cast<unsigned>(reader);
    unsigned seq = 16 + env.random().below(25);
    uint32_t offset = 0x4000 * kind;
    uint32_t q = 0x40000 + offset, k = 0x60000 + offset, v = 0x80000 + offset;
    uint32_t s = 0xa0000 + offset, p = 0xc0000 + offset, o = 0xe0000 + offset;
    Instr load_k = load_random(env, layout, k, seq, dh, pitch);
    Instr load_v = load_random(env, layout, v, seq, dh, pitch);
    Instr load_q = load_random(env, layout, q, seq, dh, pitch);
    Instr load_p = load_random(env, layout, p, seq, pitch, pitch);
    int32_t factor = 100 + static_cast<int32_t>(env.random().below(27));
    std::vector<Instr> program = {instr_load_param(exp_mem, kParamExp, 256), load_k, load_v, load_q};
    program.push_back(instr_qk(QkFields{q, s, k, dh, pitch, pitch, env.random().chance(30) ? -factor : factor, 20, 0}));
    if (reader == Reader::kSoftmax) program.push_back(load_p);
    program.push_back(instr_softmax(s, p, pitch, pitch));
    program.push_back(instr_av(AvFields{p, o, v, dh, pitch, pitch, factor, 22, 0}));
    uint64_t p_out = layout.outputs.take(static_cast<uint64_t>(seq) * pitch);
    uint64_t o_out = layout.outputs.take(static_cast<uint64_t>(seq) * pitch);
    program.push_back(instr_store(p_out, p, pitch, seq, pitch, pitch));
    program.push_back(instr_store(o_out, o, pitch, seq, pitch, pitch));
    program.push_back(instr_end());
    Job job = queue_program(env, layout, 0x35000 + kind, seq, program);

    // Q, or the LOAD that SOFTMAX waits for, is held while the error is planted
    const Instr& held = reader == Reader::kSoftmax ? load_p : load_q;
    uint64_t held_low = instr_memory(held);
    env.mem.hold_rules.push_back({false, held_low, held_low + instr_rows_bytes(held), 1, -1});
    uint32_t busy = env.read(kRegArrayBusy);
    uint32_t faults = env.read(kRegFaultCount);
    env.ring_doorbell();
    uint32_t word = 0;
    uint8_t unit = kUnitArray;
    uint8_t opcode = kOpQk;
    unsigned row = env.random().below(seq);
    if (reader == Reader::kSoftmax) {
      run_until(env, [&] { return loaded(env, load_q) && loaded(env, load_k); }, 400000, "Q and K loaded");
      wait_array_done(env, busy, 400, 400000);
      env.idle(200);
      word = s + row * pitch + 8 * env.random().below(seq / 8);
      unit = kUnitSoftmax;
      opcode = kOpSoftmax;
    } else {
      run_until(env, [&] { return loaded(env, load_k) && loaded(env, load_v); }, 400000, "K and V loaded");
      env.idle(100);
      word = (reader == Reader::kQk ? k : v) + row * pitch + 8 * env.random().below(dh / 8);
      opcode = reader == Reader::kQk ? kOpQk : kOpAv;
    }
    env.report().check_eq(env.read(kRegFaultCount), faults, "FAULT_COUNT before the error is planted");
    rams.flip_double(word);
    std::printf("L %u: double-bit error planted at 0x%05x, a %s\n", seq, word, names[kind]);
    env.mem.hold_rules.clear();
    env.mem.release_held();
    env.wait_idle(400000);

    bool found = expect_word(env, faults, unit, word, job.tag, names[kind]);
    size_t first = env.results.size();
    env.run_model([&](unsigned slot) {
      JobScript script;
      if (found && slot == job.slot) script.injections.push_back({0, index_of(job, opcode), kEvEccDouble, unit, word});
      return script;
    });
    if (env.results.size() == first + 1) {
      env.report().check_eq(env.results[first].status, kStatusOk, names[kind]);
      env.report().check_eq(env.results[first].retries, 1, names[kind]);
    }
  }

  unsigned unit = gemm_unit(env.build);
  gemm_job(env, layout, 0x35010, {make_gemm(env, 24, 2 * unit, unit)});
  env.ring_doorbell();
  env.wait_idle(400000);
  env.run_model();
  env.report().check_eq(env.results.back().status, kStatusOk, "job after the attention faults");
  finish_checks(env);
  check_windows(env, kRecoveryBound);
}

// several bad words in one request

// The scratchpad reads of one port accepted from mark up to the first abort,
// in acceptance order.
std::vector<TraceRecord> reads_before_abort(Env& env, size_t mark, unsigned kind) {
  const std::vector<TraceRecord>& records = top_trace().records;
  std::vector<TraceRecord> reads;
  bool aborted = false;
  for (size_t i = mark; i < records.size() && !aborted; ++i) {
    if (records[i].kind == kTraceAbort) aborted = true;
    if (records[i].kind == kind) reads.push_back(records[i]);
  }
  env.report().check(!reads.empty(), "no scratchpad read in the trace of the checker");
  env.report().check(aborted, "no abort in the trace of the checker");
  return reads;
}

uint64_t abort_cycle(size_t mark) {
  const std::vector<TraceRecord>& records = top_trace().records;
  for (size_t i = mark; i < records.size(); ++i) {
    if (records[i].kind == kTraceAbort) return records[i].cycle;
  }
  return 0;
}

// planted words inside the accepted reads, once for each read
std::vector<uint32_t> words_read(const std::vector<TraceRecord>& reads, unsigned read_bytes, const std::set<uint32_t>& words) {
  std::vector<uint32_t> found;
  for (const TraceRecord& read : reads) {
    for (uint32_t word : words) {
      if (word >= read.address && word < read.address + read_bytes) found.push_back(word);
    }
  }
  return found;
}

// Two, four and eight double-bit errors in one 64-byte block of a row that
// SOFTMAX or LAYERNORM reads, and twelve in two blocks of one row. Each word
// of a read granted before the abort is one ECC_DOUBLE fault, in grant and
// address order, the first one primary. The reads granted are taken from the
// checker's trace, because SOFTMAX reads a block as two 32-byte requests and
// the abort may withdraw the second before its grant. Up to eight words are
// rewritten and the job is retried. With more than eight the rewrite is
// incomplete and the job retires FAILED although RETRY_LIMIT allows a retry.
void test_fault_accounting_rows(Env& env) {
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
  const unsigned hidden = 128;
  std::vector<uint8_t> norms(2 * hidden);
  for (auto& byte : norms) byte = static_cast<uint8_t>(env.random().next());
  uint64_t norm_mem = layout.inputs.take(norms.size());
  env.poke(norm_mem, norms.data(), norms.size());
  uint32_t dropped = env.read(kRegFaultDropped);
  uint32_t tag = 0x36000;
  unsigned round = 0;

  for (bool softmax : {true, false}) {
    for (unsigned count : {2u, 4u, 8u, 12u}) {
      if (!env.running()) return;
      uint32_t base = 0x40000 + 0x20000 * (round % 3) + 0x4000 * (round / 3);
      uint32_t src = base, dst = base + 0x2000;
      unsigned seq = softmax ? 128 : 16 + env.random().below(17);
      unsigned rows = softmax ? 16 + env.random().below(17) : seq;
      unsigned row_bytes = softmax ? 128 : hidden;
      Instr load_src = load_random(env, layout, src, rows, row_bytes, row_bytes);
      Instr load_dst = load_random(env, layout, dst, rows, row_bytes, row_bytes);
      std::vector<Instr> program;
      if (softmax) {
        program = {instr_load_param(exp_mem, kParamExp, 256), load_src, load_dst,
                   instr_softmax(src, dst, row_bytes, row_bytes, rows)};
      } else {
        LayernormFields fields{src, dst, kParamFree, kParamFree + hidden, hidden, hidden, 32 + env.random().below(3), 0};
        program = {instr_load_param(norm_mem, kParamFree, 2 * hidden), load_src, load_dst, instr_layernorm(fields)};
      }
      uint64_t out = layout.outputs.take(static_cast<uint64_t>(rows) * row_bytes);
      program.push_back(instr_store(out, dst, row_bytes, rows, row_bytes, row_bytes));
      program.push_back(instr_end());
      Job job = queue_sized(env, layout, tag++, seq, softmax ? 64 : hidden, 1, program);

      // up to eight words of one aligned 64-byte block of a row, then the next block
      unsigned row = env.random().below(rows);
      uint32_t block = src + row * row_bytes + (count > 8 ? 0 : 64 * env.random().below(2));
      std::vector<uint32_t> candidates;
      for (unsigned i = 0; i < 8; ++i) candidates.push_back(block + 8 * i);
      std::set<uint32_t> words;
      while (words.size() < std::min(count, 8u)) words.insert(candidates[env.random().below(8)]);
      for (unsigned i = 0; words.size() < count; ++i) words.insert(block + 64 + 8 * i);

      uint64_t held_low = instr_memory(load_dst);
      env.mem.hold_rules.push_back({false, held_low, held_low + instr_rows_bytes(load_dst), 1, -1});
      uint32_t faults = env.read(kRegFaultCount);
      size_t mark = top_trace().records.size();
      size_t grant_mark = top_trace().grants.size();
      env.ring_doorbell();
      run_until(env, [&] { return loaded(env, load_src); }, 400000, "source rows loaded");
      env.idle(100);
      Planted planted;
      for (uint32_t word : words) {
        rams.flip_double(word);
        planted[word] = env.now();
      }
      env.mem.hold_rules.clear();
      env.mem.release_held();
      env.wait_idle(400000);

      const char* reader = softmax ? "SOFTMAX" : "LAYERNORM";
      uint8_t unit = softmax ? kUnitSoftmax : kUnitLayernorm;
      unsigned read_bytes = softmax ? 32 : 64;
      std::vector<TraceRecord> reads = reads_before_abort(env, mark, softmax ? kTraceSmxRead : kTraceLnmRead);
      std::vector<uint32_t> reported = words_read(reads, read_bytes, words);
      std::set<uint32_t> distinct(reported.begin(), reported.end());
      std::printf("round %u: %u double-bit errors from 0x%05x in a row read by %s, %zu of them in reads granted before the "
                  "abort at cycle %" PRIu64 "\n",
                  round, count, *words.begin(), reader, distinct.size(), abort_cycle(mark));
      for (const TraceRecord& read : reads) {
        if (read.address + read_bytes > *words.begin() && read.address <= *words.rbegin()) {
          std::printf("  read of 0x%05x granted at cycle %" PRIu64 "\n", read.address, read.cycle);
        }
      }
      if (!env.report().check(!reported.empty(), "round %u: no read of a planted word granted before the abort", round)) return;
      std::vector<Expected> wanted;
      for (uint32_t word : reported) wanted.push_back({kEvEccDouble, unit, word, !wanted.empty(), 1, job.tag});
      std::string what = std::to_string(count) + " bad words read by " + reader;
      expect_entries(env, faults, wanted, what.c_str());
      env.report().check_eq(env.read(kRegFaultDropped) - dropped, 0, "FAULT_DROPPED after double-bit errors only");
      // every read accepted, before the abort or after it, returned and had its words logged
      if (grant_trace_on(env)) check_accounting(env, trace_reads(grant_mark, planted), planted, entries_since(env, faults), what.c_str());

      bool complete = distinct.size() <= 8;
      if (!complete) env.model.set_retry_limit(0);
      size_t first = env.results.size();
      env.run_model([&](unsigned slot) {
        JobScript script;
        if (slot == job.slot) {
          script.injections.push_back({0, index_of(job, softmax ? kOpSoftmax : kOpLayernorm), kEvEccDouble, unit, reported.front()});
        }
        return script;
      });
      env.model.set_retry_limit(2);
      if (env.results.size() == first + 1) {
        env.report().check_eq(env.results[first].status, complete ? kStatusOk : kStatusFailed, what.c_str());
        env.report().check_eq(env.results[first].retries, complete ? 1 : 0, what.c_str());
      }
      ++round;
    }
  }
  finish_checks(env);
}

// A SOFTMAX reads a 64-byte block as two 32-byte requests. An AV runs beside
// it and writes its head of 36 bytes into the group of the scores, 32 bytes
// past the head's own column offset, where its merged output words hold the
// banks of the score reads. The sequence length is not a multiple of 8 and
// the probabilities are written in place or beside the scores in the same
// group, so the softmax merges the last word of every probability row as
// well. Double-bit errors are planted in both halves of a block two rows
// ahead of the reads, so the first half raises the abort while the second
// can still wait in the port's buffer. An accepted read is never withdrawn,
// so the second read is then granted after the abort and its word is logged
// as a secondary fault of the drained attempt. A read is granted four cycles
// before its data returns. Each job changes the length, the place of the
// probabilities and the planted block and words. Every job must log exactly
// the planted words of the reads accepted before the abort, and at least one
// must have the second read accepted before the abort and granted after it,
// with output rows written from the first read to that grant.
void test_fault_accounting_withdrawn(Env& env) {
  bring_up(env);
  Layout layout;
  SpadRams rams(env);
  if (!rams.check_map(layout, kSpadActBase + 64 * env.random().below(256))) return;
  env.model.build_all_steps();
  env.mem.log_beats(true);
  env.write(kRegAxiTimeout, 50000);
  MemSettings& settings = env.mem.settings;
  settings = MemSettings();
  settings.read_latency_min = settings.read_latency_max = 24;
  settings.write_latency_min = settings.write_latency_max = 24;
  settings.ar_stall = settings.aw_stall = settings.w_stall = 0;
  settings.r_gap = settings.b_gap = 0;
  settings.interleave = 0;
  env.lite_gap = 0;
  std::vector<uint8_t> table = exp_table();
  uint64_t exp_mem = layout.inputs.take(table.size());
  env.poke(exp_mem, table.data(), table.size());

  // the last probability word of a row lands in lane 7, 6, 5 or 4
  const unsigned lengths[] = {124, 116, 108, 100};
  const unsigned hidden = 576, heads = 16, dh = hidden / heads, head = 1, pitch = 128;
  const uint32_t p_in = 0x40000, v = 0x60000, s = 0x80000, o = 0x84000, beside = 0x98000;
  const uint32_t o_head = o + dh * head + 32;
  const uint64_t grant_to_data = 4;
  uint32_t dropped = env.read(kRegFaultDropped);
  unsigned jobs = 0;
  unsigned buffered = 0;
  uint64_t latest = 0;

  for (unsigned attempt = 0; attempt < 8 && env.running(); ++attempt) {
    const unsigned seq = lengths[attempt % 4];
    const bool in_place = attempt < 4;
    const uint32_t p_out = in_place ? s : beside;
    Instr load_p = load_random(env, layout, p_in, seq, pitch, pitch);
    Instr load_v = load_random(env, layout, v, seq, hidden, hidden);
    Instr load_s = load_random(env, layout, s, seq, pitch, pitch);
    int32_t factor = 100 + static_cast<int32_t>(env.random().below(27));
    std::vector<Instr> program = {instr_load_param(exp_mem, kParamExp, 256), load_p, load_v, load_s};
    program.push_back(instr_av(AvFields{p_in, o_head, v + dh * head, dh, pitch, hidden, factor, 22, 0}));
    program.push_back(instr_softmax(s, p_out, pitch, pitch));
    uint64_t o_mem = layout.outputs.take(static_cast<uint64_t>(seq) * hidden);
    uint64_t p_mem = layout.outputs.take(static_cast<uint64_t>(seq) * pitch);
    program.push_back(instr_store(o_mem, o, hidden, seq, hidden, hidden));
    program.push_back(instr_store(p_mem, p_out, pitch, seq, pitch, pitch));
    program.push_back(instr_end());
    Job job = queue_sized(env, layout, 0x36100 + attempt, seq, hidden, heads, program);
    ++jobs;

    // the scores arrive once the AV writes its first row
    uint64_t s_mem = instr_memory(load_s);
    env.mem.hold_rules.push_back({false, s_mem, s_mem + instr_rows_bytes(load_s), 1, -1});
    const std::vector<TraceRecord>& records = top_trace().records;
    size_t mark = records.size();
    auto last_of = [&](unsigned kind, uint32_t low, uint32_t high) -> const TraceRecord* {
      for (size_t i = records.size(); i-- > mark;) {
        if (records[i].kind == kind && records[i].address >= low && records[i].address < high) return &records[i];
      }
      return nullptr;
    };
    auto count_of = [&](unsigned kind, uint32_t low, uint32_t high) {
      size_t count = 0;
      for (size_t i = mark; i < records.size(); ++i) {
        count += records[i].kind == kind && records[i].address >= low && records[i].address < high;
      }
      return count;
    };
    uint32_t o_end = o + seq * hidden;
    uint32_t s_end = s + seq * pitch;
    uint32_t faults = env.read(kRegFaultCount);
    size_t grant_mark = top_trace().grants.size();
    env.ring_doorbell();
    if (!run_until(env, [&] { return count_of(kTraceRqwWrite, o, o_end) >= 1; }, 400000, "AV rows written")) return;
    env.mem.hold_rules.clear();
    env.mem.release_held();
    if (!run_until(env, [&] { return count_of(kTraceSmxRead, s, s_end) >= 4; }, 20000, "scores read")) return;

    // two rows ahead, while the AV still writes
    const TraceRecord* last_read = last_of(kTraceSmxRead, s, s_end);
    unsigned row = (last_read->address - s) / pitch + 2;
    if (!env.report().check(row < seq, "the scores were read too far to plant a row ahead")) return;
    uint32_t block = s + row * pitch + 64 * env.random().below(2);
    const uint32_t halves[2] = {block, block + 32};
    std::set<uint32_t> words = {halves[0] + 8 * env.random().below(4), halves[1] + 8 * env.random().below(4)};
    Planted planted;
    uint64_t planted_at = env.now();
    for (uint32_t word : words) {
      rams.flip_double(word);
      planted[word] = planted_at;
    }
    env.wait_idle(400000);
    if (!grant_trace_on(env)) return;

    // acceptance from the grant monitor, grant from the response
    std::vector<TraceRecord> reads = reads_before_abort(env, mark, kTraceSmxRead);
    std::vector<uint32_t> reported = words_read(reads, 32, words);
    uint64_t aborted = abort_cycle(mark);
    ReadTrace trace = trace_reads(grant_mark, planted);
    const TracedRead* half_reads[2] = {nullptr, nullptr};
    for (const TracedRead& read : trace.reads) {
      if (read.request.port != kPortSmx || read.request.cycle < planted_at) continue;
      for (unsigned half = 0; half < 2; ++half) {
        if (!half_reads[half] && read.request.address == halves[half]) half_reads[half] = &read;
      }
    }
    std::printf("job 0x%x: L %u, probabilities %s, words 0x%05x and 0x%05x of row %u planted at cycle %" PRIu64
                ", abort at cycle %" PRIu64 ", %zu of them in reads accepted before it\n",
                job.tag, seq, in_place ? "in place" : "beside the scores", *words.begin(), *words.rbegin(), row, planted_at,
                aborted, reported.size());
    uint64_t first_seen = half_reads[0] ? half_reads[0]->request.cycle : aborted;
    for (size_t i = mark; i < records.size() && records[i].cycle <= aborted + 16; ++i) {
      const TraceRecord& record = records[i];
      if (record.kind == kTraceRqwWrite && record.cycle + 16 >= first_seen) {
        std::printf("  output row 0x%05x accepted at cycle %" PRIu64 "\n", record.address, record.cycle);
      }
    }
    for (unsigned half = 0; half < 2; ++half) {
      const TracedRead* read = half_reads[half];
      if (!read) {
        std::printf("  no read of 0x%05x in the attempt\n", halves[half]);
        continue;
      }
      std::printf("  score read 0x%05x accepted at cycle %" PRIu64 ", returned at cycle %" PRIu64 ", poison %d\n",
                  read->request.address, read->request.cycle, read->returned, read->poison);
      env.report().check(read->returned >= read->request.cycle + grant_to_data + 1,
                         "job 0x%x: read of 0x%05x returned %" PRIu64 " cycles after its handshake", job.tag,
                         read->request.address, read->returned - read->request.cycle);
    }

    const TracedRead* first_read = half_reads[0];
    const TracedRead* second_read = half_reads[1];
    env.report().check(first_read && first_read->request.cycle < aborted,
                       "job 0x%x: the first read of the planted block was not accepted before the abort", job.tag);
    if (second_read && second_read->returned != 0 && second_read->request.cycle < aborted) {
      uint64_t granted = second_read->returned - grant_to_data;
      size_t av_writes = 0;
      for (size_t i = mark; i < records.size() && records[i].cycle <= granted; ++i) {
        av_writes += records[i].kind == kTraceRqwWrite && records[i].cycle >= first_seen;
      }
      if (granted > aborted && av_writes == 0) {
        std::printf("  the second read was granted after the abort with no output row written beside it\n");
      }
      if (granted > aborted && av_writes > 0) {
        ++buffered;
        latest = std::max(latest, granted - aborted);
        std::printf("  the second read waited in the buffer across the abort and was granted at cycle %" PRIu64 "\n", granted);
        uint32_t word = *words.rbegin();
        env.report().check(std::find(second_read->bad.begin(), second_read->bad.end(), word) != second_read->bad.end(),
                           "job 0x%x: the buffered read of 0x%05x did not cover its planted word", job.tag, halves[1]);
        std::vector<FaultEntry> got = entries_since(env, faults);
        auto entry = std::find_if(got.begin(), got.end(), [&](const FaultEntry& item) { return item.address == word; });
        if (env.report().check(entry != got.end(), "job 0x%x: word 0x%05x of the buffered read was not logged", job.tag, word)) {
          match_entry(env, *entry, {kEvEccDouble, kUnitSoftmax, word, true, 1, job.tag}, "word of the read granted after the abort");
        }
      }
    }
    if (!env.report().check(!reported.empty(), "job 0x%x: no planted word in a read accepted before the abort", job.tag)) return;

    std::vector<Expected> wanted;
    for (uint32_t word : reported) wanted.push_back({kEvEccDouble, kUnitSoftmax, word, !wanted.empty(), 1, job.tag});
    expect_entries(env, faults, wanted, "planted words of the reads accepted before the abort");
    check_accounting(env, trace, planted, entries_since(env, faults), "reads accepted around the abort");
    env.report().check_eq(env.read(kRegFaultDropped) - dropped, 0, "FAULT_DROPPED after double-bit errors only");

    size_t first = env.results.size();
    run_model_with(env, job.slot, {0, index_of(job, kOpSoftmax), kEvEccDouble, kUnitSoftmax, reported.front()});
    if (env.report().check(env.results.size() == first + 1, "one job retired by the model")) {
      env.report().check_eq(env.results[first].status, kStatusOk, "job status");
      env.report().check_eq(env.results[first].retries, 1, "job retries");
    }
  }
  std::printf("%u of %u jobs had the second read of the planted block buffered across the abort, granted at most %" PRIu64
              " cycle%s after it\n",
              buffered, jobs, latest, latest == 1 ? "" : "s");
  env.report().check(buffered > 0, "no job had the second read of the planted block accepted before the abort and granted after it");
  finish_checks(env);
  check_windows(env, kRecoveryBound);
}

// words outside the operands

// A head of 36 bytes that starts 4 bytes into a word, with the last key's
// slice ending at the last word of a group. Double-bit errors sit in the
// word just past the head in rows of Q, K and V, which holds the next head's
// bytes, and in the head's words of the row after the last key, in the next
// group. No step reads them, so the job retires OK with nothing logged.
// With +group_end=0 the last key ends in the middle of a group instead.
void test_unused_words(Env& env) {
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

  const unsigned hidden = 576, heads = 16, dh = hidden / heads, pitch = hidden, s_pitch = 64;
  // heads 7 and 15 end on a 32-byte boundary, which puts K's base on one
  const unsigned head = env.random().chance(50) ? 7 : 15;
  const unsigned seq = 16 + env.random().below(17);
  const uint32_t keys_end = plusarg_u64(env.context(), "group_end", 1) ? 0x80000 : 0x70000;
  uint32_t k = keys_end - (seq - 1) * pitch - dh * (head + 1);
  uint32_t q = 0x40000, v = 0xa0000, s = 0xc0000, o = 0xe0000;
  Instr load_k = load_random(env, layout, k, seq, pitch, pitch);
  Instr load_v = load_random(env, layout, v, seq, pitch, pitch);
  Instr load_q = load_random(env, layout, q, seq, pitch, pitch);
  Instr load_s = load_random(env, layout, s, seq, s_pitch, s_pitch);
  std::vector<Instr> program = {instr_load_param(exp_mem, kParamExp, 256), load_k, load_v, load_q, load_s};
  int32_t factor = 100 + static_cast<int32_t>(env.random().below(27));
  program.push_back(instr_qk(QkFields{q + dh * head, s, k + dh * head, dh, pitch, s_pitch, factor, 20, 0}));
  program.push_back(instr_softmax(s, s, s_pitch, s_pitch));
  program.push_back(instr_av(AvFields{s, o + dh * head, v + dh * head, dh, s_pitch, pitch, factor, 22, 0}));
  uint64_t p_out = layout.outputs.take(static_cast<uint64_t>(seq) * s_pitch);
  uint64_t o_out = layout.outputs.take(static_cast<uint64_t>(seq) * pitch);
  program.push_back(instr_store(p_out, s, s_pitch, seq, s_pitch, s_pitch));
  program.push_back(instr_store(o_out, o, pitch, seq, pitch, pitch));
  program.push_back(instr_end());
  Job job = queue_sized(env, layout, 0x37000, seq, hidden, heads, program);

  std::set<uint32_t> words;
  auto past_head = [&](uint32_t base, unsigned row) { return base + row * pitch + dh * (head + 1); };
  for (uint32_t base : {q, k, v}) {
    words.insert(past_head(base, seq - 1));
    for (unsigned i = 0; i < 2; ++i) words.insert(past_head(base, env.random().below(seq - 1)));
  }
  uint32_t after_keys = k + seq * pitch + dh * head;
  words.insert(after_keys & ~7u);
  words.insert((after_keys + dh - 1) & ~7u);
  std::printf("L %u, head %u of 36 bytes, K from 0x%05x, last key's slice ends at 0x%05x\n", seq, head, k + dh * head,
              k + (seq - 1) * pitch + dh * (head + 1));

  env.mem.hold_rules.push_back({false, instr_memory(load_s), instr_memory(load_s) + instr_rows_bytes(load_s), 1, -1});
  uint32_t faults = env.read(kRegFaultCount);
  env.ring_doorbell();
  run_until(env, [&] { return loaded(env, load_k) && loaded(env, load_v) && loaded(env, load_q); }, 400000, "Q, K and V loaded");
  env.idle(100);
  for (uint32_t word : words) {
    std::printf("  double-bit error at 0x%05x\n", word);
    rams.flip_double(word);
  }
  env.mem.hold_rules.clear();
  env.mem.release_held();
  env.wait_idle(400000);

  std::vector<FaultEntry> got = entries_since(env, faults);
  for (const FaultEntry& entry : got) print_entry(entry);
  env.report().check(got.empty(), "%zu faults logged for words that no step uses", got.size());
  env.run_model();
  if (env.report().check(!env.results.empty(), "no job retired in the model")) {
    env.report().check_eq(env.results.back().status, kStatusOk, "job status");
    env.report().check_eq(env.results.back().retries, 0, "retries");
  }
  uint32_t record = env.mem.memory.read32(env.slot_address(job.slot) + kRecordOffset);
  env.report().check_eq(record, 0x80000000u | kStatusOk, "record word 0");
  finish_checks(env);
}

}  // namespace

const CaseEntry kSpillWriteError("spill_write_error", test_spill_write_error);
const CaseEntry kSpillReadError("spill_read_error", test_spill_read_error);
const CaseEntry kEccAttentionReads("ecc_attention_reads", test_ecc_attention_reads);
const CaseEntry kFaultAccountingRows("fault_accounting_rows", test_fault_accounting_rows);
const CaseEntry kFaultAccountingWithdrawn("fault_accounting_withdrawn", test_fault_accounting_withdrawn);
const CaseEntry kUnusedWords("unused_words", test_unused_words);

}  // namespace smn
