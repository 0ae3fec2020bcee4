#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "smn_cases.h"
#include "smn_fault_env.h"
#include "smn_spill.h"
#include "smn_trace.h"

using namespace smn;

namespace {

constexpr uint32_t kActBytes = kSpadActEnd - kSpadActBase;
constexpr unsigned kCopyRowBytes = 32768;
constexpr unsigned kParamWords = kParamBytes / 8;
// pattern kept past the last output, so that a write beyond it shows
constexpr uint64_t kGuardBytes = 65536;

// written bytes take the model's value and kept bytes their value before the job
enum ByteRule : uint8_t { kKept = 0, kWritten = 1 };

struct Footprint {
  std::vector<uint8_t> rule = std::vector<uint8_t>(kActBytes, kKept);
  std::vector<int> step = std::vector<int>(kActBytes, -1);

  void rows(uint32_t address, unsigned count, unsigned bytes, unsigned pitch, int index) {
    for (unsigned i = 0; i < count; ++i) {
      uint32_t row = address + i * pitch - kSpadActBase;
      for (unsigned b = 0; b < bytes; ++b) mark(row + b, kWritten, index);
    }
  }

  void mark(uint32_t offset, ByteRule value, int index) {
    if (offset >= kActBytes) return;
    rule[offset] = value;
    step[offset] = index;
  }
};

Footprint footprint_of(const std::vector<Instr>& program, const LayerShape& shape) {
  Footprint footprint;
  for (size_t i = 0; i < program.size(); ++i) {
    const auto& w = program[i].word;
    int index = static_cast<int>(i);
    unsigned rows = (w[11] & 0x3ff) ? (w[11] & 0x3ff) : shape.seq;
    uint32_t out = w[4] & 0x1fffff;
    unsigned out_pitch = w[7] >> 16;
    switch (w[0] & 0xff) {
      case kOpLoad:
        footprint.rows(w[3] & 0x1fffff, w[4] >> 16, w[4] & 0xffff, w[6] & 0x1fffff, index);
        break;
      case kOpGemm: {
        GemmFields fields = decode_gemm(program[i]);
        footprint.rows(fields.y_addr, rows, fields.n, fields.y_pitch, index);
        break;
      }
      case kOpQk:
      case kOpSoftmax:
        footprint.rows(out, rows, shape.seq, out_pitch, index);
        break;
      case kOpAv:
        footprint.rows(out, rows, w[6] & 0xffff, out_pitch, index);
        break;
      case kOpLayernorm:
        footprint.rows(out, rows, shape.hidden, out_pitch, index);
        break;
      default:
        break;
    }
  }
  return footprint;
}

const char* opcode_name(uint8_t opcode) {
  switch (opcode) {
    case kOpLoad: return "LOAD";
    case kOpGemm: return "GEMM";
    case kOpQk: return "QK";
    case kOpAv: return "AV";
    case kOpSoftmax: return "SOFTMAX";
    case kOpLayernorm: return "LAYERNORM";
    default: return "step";
  }
}

std::vector<bool> all_valid(unsigned seq) { return std::vector<bool>(seq, true); }

// An AV step alone in its output tensor, so that every requantizer write
// granted inside the tensor's rows is its own.
struct SoloHead {
  uint32_t base = 0;
  unsigned offset = 0;
  unsigned dh = 0;
  unsigned pitch = 0;
  unsigned rows = 0;
};

class Collateral {
 public:
  Collateral(Env& env, Images& images) : env_(env), images_(images), rams_(env) {}

  // random bytes into every activation byte and the whole parameter store
  bool fill(const LayerShape& shape) {
    if (!env_.report().check(env_.sram_problem.empty(), "%s", env_.sram_problem.c_str())) return false;
    if (!env_.report().check(rams_.complete(), "RAM models of the parameter store found")) return false;
    std::vector<uint8_t> image(kActBytes + kParamBytes);
    for (auto& byte : image) byte = static_cast<uint8_t>(env_.random().next());
    uint64_t source = images_.inputs.take(image.size());
    env_.poke(source, image.data(), image.size());
    std::vector<Instr> program = {
        instr_load(source, kSpadActBase, kCopyRowBytes, kActBytes / kCopyRowBytes, kCopyRowBytes, kCopyRowBytes),
        instr_load_param(source + kActBytes, 0, kParamBytes), instr_end()};
    QueuedJob job = queue_program(env_, images_, 0x3c000, shape, program, all_valid(shape.seq));
    if (!run(job, "scratchpad fill")) return false;
    bool same = std::equal(image.begin(), image.begin() + kActBytes, env_.model.spad() + kSpadActBase) &&
                std::equal(image.begin() + kActBytes, image.end(), env_.model.param());
    return env_.report().check(same, "the model does not hold the fill image");
  }

  // runs a queued job, reads every activation byte back with a STORE and
  // compares it, then checks the parameter store
  void check_job(const QueuedJob& job, const LayerShape& shape, const char* what) {
    std::vector<uint8_t> before(env_.model.spad() + kSpadActBase, env_.model.spad() + kSpadActEnd);
    Footprint footprint = footprint_of(job.program, shape);
    uint64_t readback = images_.outputs.take(kActBytes);
    cover_outputs();
    trace_mark = top_trace().records.size();
    if (!run(job, what)) return;
    trace_end = top_trace().records.size();

    std::vector<Instr> program = {
        instr_store(readback, kSpadActBase, kCopyRowBytes, kActBytes / kCopyRowBytes, kCopyRowBytes, kCopyRowBytes),
        instr_end()};
    QueuedJob store = queue_program(env_, images_, job.tag | 0x800, shape, program, all_valid(shape.seq));
    if (!run(store, "scratchpad read-back")) return;

    // every byte against the model
    const uint8_t* spad = env_.model.spad() + kSpadActBase;
    uint64_t count[2] = {0, 0};
    uint64_t differ[2] = {0, 0};
    uint64_t moved = 0;
    unsigned shown = 0;
    for (uint32_t a = 0; a < kActBytes; ++a) {
      uint8_t rule = footprint.rule[a];
      uint8_t got = env_.mem.memory.read8(readback + a);
      ++count[rule];
      if (rule != kWritten && spad[a] != before[a]) ++moved;
      if (got == spad[a]) continue;
      ++differ[rule];
      if (shown++ >= 12) continue;
      std::printf("  scratchpad 0x%05x: got 0x%02x, expected 0x%02x, %s\n", kSpadActBase + a, got, spad[a],
                  describe(footprint, job.program, a).c_str());
    }
    std::printf("%s: %" PRIu64 " bytes written and %" PRIu64 " kept; %" PRIu64 " written and %" PRIu64
                " kept bytes differ\n",
                what, count[kWritten], count[kKept], differ[kWritten], differ[kKept]);
    env_.report().check(moved == 0, "%s: the model changed %" PRIu64 " bytes outside the outputs of the program", what,
                        moved);
    env_.report().check(differ[kWritten] == 0, "%s: %" PRIu64 " output bytes differ from the model", what,
                        differ[kWritten]);
    env_.report().check(differ[kKept] == 0, "%s: %" PRIu64 " bytes outside the outputs changed", what, differ[kKept]);
    check_param(job.tag | 0x400, what, shape);
  }

  // requantizer writes granted inside the rows of a solo head, by offset in the row
  void show_grants(const SoloHead& head, const char* what) {
    const std::vector<TraceRecord>& records = top_trace().records;
    std::map<unsigned, unsigned> offsets;
    uint32_t end = head.base + head.rows * head.pitch;
    for (size_t i = trace_mark; i < trace_end && i < records.size(); ++i) {
      const TraceRecord& record = records[i];
      if (record.kind != kTraceRqwWrite || record.address < head.base || record.address >= end) continue;
      ++offsets[(record.address - head.base) % head.pitch];
    }
    std::printf("%s, bytes %u to %u of each row: requantizer writes granted at row offsets", what, head.offset,
                head.offset + head.dh - 1);
    for (const auto& entry : offsets) std::printf(" %u (%u rows)", entry.first, entry.second);
    std::printf("\n");
    env_.report().check(!offsets.empty(), "%s: no requantizer write in the trace", what);
  }

  // memory of the whole run: no page that the model lacks, then every byte
  void finish() {
    std::vector<uint64_t> pages = env_.mem.memory.page_numbers();
    uint64_t extra = 0;
    for (uint64_t page : pages) {
      if (env_.model.memory.has_page(page)) continue;
      if (extra++ < 4) {
        std::printf("  memory page 0x%010" PRIx64 " written by the design only\n", page * Memory::kPageBytes);
      }
    }
    std::printf("memory: %zu pages compared with the model's, %" PRIu64 " bytes of them filled around the outputs\n",
                env_.model.memory.page_numbers().size(), covered_ - (kOutputBase - Memory::kPageBytes));
    env_.report().check(extra == 0, "%" PRIu64 " memory pages written outside the model's", extra);
    env_.report().check_eq(env_.read(kRegFaultCount), 0, "FAULT_COUNT");
    env_.report().check_eq(env_.read(kRegFaultDropped), 0, "FAULT_DROPPED");
    env_.report().check_eq(env_.read(kRegEccCorr), 0, "ECC_CORR");
    ::smn::finish(env_);
  }

  size_t trace_mark = 0;
  size_t trace_end = 0;

 private:
  bool run(const QueuedJob& job, const char* what) {
    size_t first = env_.results.size();
    env_.ring_doorbell();
    env_.wait_idle(4000000);
    env_.run_model();
    if (!env_.report().check(env_.results.size() == first + 1, "%s: %zu jobs retired by the model", what,
                             env_.results.size() - first)) {
      return false;
    }
    const JobResult& result = env_.results.back();
    uint32_t record = env_.mem.memory.read32(env_.slot_address(job.slot) + kRecordOffset);
    return env_.report().check(result.status == kStatusOk && (record & 0xff) == kStatusOk,
                               "%s: job 0x%x retired with status %u in the record, %u in the model", what, job.tag,
                               record & 0xff, result.status);
  }

  // pattern over the outputs taken since the last call and a guard past them
  void cover_outputs() {
    uint64_t end = images_.outputs.take(0) + kGuardBytes;
    if (!covered_) covered_ = kOutputBase - Memory::kPageBytes;
    std::vector<uint8_t> bytes(end - covered_);
    for (auto& byte : bytes) byte = static_cast<uint8_t>(env_.random().next());
    env_.poke(covered_, bytes.data(), bytes.size());
    covered_ = end;
  }

  // The parameter store cannot be read back, so its RAM words are compared
  // with the words that a LOAD_PARAM of the model's image leaves there.
  void check_param(uint32_t tag, const char* what, const LayerShape& shape) {
    std::vector<uint64_t> after = param_words();
    uint64_t source = images_.inputs.take(kParamBytes);
    env_.poke(source, env_.model.param(), kParamBytes);
    QueuedJob job = queue_program(env_, images_, tag, shape, {instr_load_param(source, 0, kParamBytes), instr_end()},
                                  all_valid(shape.seq));
    if (!run(job, "parameter store reload")) return;
    std::vector<uint64_t> expected = param_words();
    unsigned differ = 0;
    for (unsigned w = 0; w < kParamWords; ++w) {
      if (after[2 * w] == expected[2 * w] && after[2 * w + 1] == expected[2 * w + 1]) continue;
      if (differ++ < 4) std::printf("  parameter store word at offset 0x%04x differs from the model's image\n", 8 * w);
    }
    std::printf("%s: %u of %u parameter store words differ from the model's image\n", what, differ, kParamWords);
    env_.report().check(differ == 0, "%s: %u parameter store words differ from the model's image", what, differ);
  }

  std::vector<uint64_t> param_words() {
    std::vector<uint64_t> words;
    for (unsigned w = 0; w < kParamWords; ++w) {
      for (unsigned col = 0; col < 2; ++col) {
        words.push_back(env_.sram.peek(rams_.instance(kSpadParamBase + 8 * w, col), w));
      }
    }
    return words;
  }

  // the step that last wrote the byte, or the nearest output within 64 bytes
  static std::string describe(const Footprint& footprint, const std::vector<Instr>& program, uint32_t offset) {
    static const char* rules[] = {"kept", "written"};
    int step = footprint.step[offset];
    int distance = 0;
    for (int d = 1; step < 0 && d <= 64; ++d) {
      for (int sign : {-1, 1}) {
        int64_t near = static_cast<int64_t>(offset) + sign * d;
        if (step < 0 && near >= 0 && near < kActBytes && footprint.rule[near] == kWritten) {
          step = footprint.step[near];
          distance = sign * d;
        }
      }
    }
    char text[96];
    if (step < 0) {
      std::snprintf(text, sizeof text, "%s, no output within 64 bytes", rules[footprint.rule[offset]]);
    } else if (distance == 0) {
      std::snprintf(text, sizeof text, "%s by step %d (%s)", rules[footprint.rule[offset]], step,
                    opcode_name(program[step].word[0] & 0xff));
    } else {
      std::snprintf(text, sizeof text, "%s, %d bytes %s the output of step %d (%s)", rules[footprint.rule[offset]],
                    distance < 0 ? -distance : distance, distance < 0 ? "past" : "before", step,
                    opcode_name(program[step].word[0] & 0xff));
    }
    return text;
  }

  Env& env_;
  Images& images_;
  fault::SpadRams rams_;
  uint64_t covered_ = 0;
};

// heads 1 and 2 side by side between heads 0 and 3, which stay out, and
// about half of the heads past them
std::vector<unsigned> chosen_heads(Random& random, unsigned heads) {
  std::vector<unsigned> list;
  for (unsigned head = 0; head < heads; ++head) {
    if (head == 1 || head == 2 || (head > 3 && random.chance(50))) list.push_back(head);
  }
  return list;
}

std::vector<uint8_t> tables() {
  std::vector<uint8_t> bytes = gelu_table();
  std::vector<uint8_t> exp = exp_table();
  bytes.insert(bytes.end(), exp.begin(), exp.end());
  return bytes;
}

// QK and SOFTMAX of the next head go ahead of AV of this one, as a program
// places them to keep the array busy
void append_heads(std::vector<Instr>& program, const LayerParams& p, const std::vector<unsigned>& heads, uint32_t q,
                  uint32_t k, uint32_t v, uint32_t o, unsigned pitch, uint32_t scores) {
  const unsigned seq = p.shape.seq, dh = p.shape.head_size(), s_pitch = row_pitch(seq);
  auto score = [&](unsigned head) { return scores + head * 0x1000; };
  auto scores_of = [&](unsigned head) {
    program.push_back(
        instr_qk(QkFields{q + head * dh, score(head), k + head * dh, dh, pitch, s_pitch, p.qk_factor, p.qk_shift, 0}));
    program.push_back(instr_softmax(score(head), score(head), s_pitch, s_pitch));
  };
  for (size_t i = 0; i < heads.size(); ++i) {
    if (i == 0) scores_of(heads[0]);
    if (i + 1 < heads.size()) scores_of(heads[i + 1]);
    uint32_t column = heads[i] * dh;
    program.push_back(
        instr_av(AvFields{score(heads[i]), o + column, v + column, dh, s_pitch, pitch, p.av_factor, p.av_shift, 0}));
  }
}

// AV of head 1 once more into a tensor of its own, at a chosen offset in the row
SoloHead solo_head(std::vector<Instr>& program, const LayerParams& p, uint32_t base, unsigned offset, uint32_t v,
                   unsigned pitch, uint32_t scores) {
  const unsigned seq = p.shape.seq, dh = p.shape.head_size();
  program.push_back(instr_av(AvFields{scores + 0x1000, base + offset, v + dh, dh, row_pitch(seq), pitch, p.av_factor,
                                      p.av_shift, 0}));
  return SoloHead{base, offset, dh, pitch, seq};
}

void print_heads(const char* what, const std::vector<unsigned>& heads) {
  std::printf("%s: heads", what);
  for (unsigned head : heads) std::printf(" %u", head);
  std::printf("\n");
}

// The target layer, then the same shape with the first norm spilled to
// memory and loaded back for the feed-forward half.
void collateral_layer(Env& env) {
  start(env);
  Images images;
  Collateral collateral(env, images);
  const LayerShape shape{64, 256, 4, 1024};
  if (!collateral.fill(shape)) return;

  LayerOptions options;
  LayerJob layer = layer_job(env, images, 0x3c100, {random_layer(env.random(), env.build, shape)}, options,
                             random_valid(env.random(), shape.seq));
  env.report().check(layer.fits, "the target layer does not fit the build");
  collateral.check_job(layer.job, shape, "target layer");
  check_layer_outputs(env, layer);

  options.spill = true;
  LayerJob spilled = layer_job(env, images, 0x3c200, {random_layer(env.random(), env.build, shape)}, options,
                               random_valid(env.random(), shape.seq));
  env.report().check(spilled.fits, "the spilled layer does not fit the build");
  collateral.check_job(spilled.job, shape, "target layer with its first norm spilled");
  check_layer_outputs(env, spilled);
  collateral.finish();
}

// Heads of 12 and 36 bytes, every other one on a 4-byte offset, with only
// some heads computed and, for the narrow heads, projections and a layer
// norm with 32 bytes of pad in each row. Head 1 is also written alone into
// tensors of its own at offsets 4 and 20 (12 bytes) and 36 and 68 (36
// bytes), and the requantizer's write grants in their rows are printed. A
// whole attention block of narrow heads follows.
void collateral_heads(Env& env) {
  start(env);
  Images images;
  Collateral collateral(env, images);
  const LayerShape narrow{64, 192, 16, 384};
  if (!collateral.fill(narrow)) return;

  // narrow heads from projections with a padded pitch
  {
    const unsigned seq = narrow.seq, h = narrow.hidden, pitch = h + 32;
    const uint32_t x = 0x40000, q = 0x60000, k = 0x80000, v = 0xa0000, o = 0xc0000, scores = 0xe0000;
    LayerParams p = random_layer(env.random(), env.build, narrow);
    LayerMemory m = place_layer_params(env.build, env.both, images.inputs, images.weights, p);
    std::vector<int8_t> input = random_bytes(env.random(), static_cast<size_t>(seq) * h);
    uint64_t x_mem = images.inputs.take(input.size());
    env.poke(x_mem, input.data(), input.size());
    std::vector<Instr> program = {instr_load_param(m.tables, kParamGelu, 512),
                                  instr_load_param(m.norms, kParamNorms, 4 * h),
                                  instr_load(x_mem, x, h, seq, h, pitch)};
    program.push_back(instr_gemm(layer_gemm(p.q, m.q, x, pitch, q, pitch, 0, 0)));
    program.push_back(instr_gemm(layer_gemm(p.k, m.k, x, pitch, k, pitch, 0, 0)));
    program.push_back(instr_gemm(layer_gemm(p.v, m.v, x, pitch, v, pitch, 0, 0)));
    program.push_back(
        instr_layernorm(LayernormFields{q, 0xd0000, kParamNorms, kParamNorms + h, pitch, pitch, p.ln1_shift, 0}));
    std::vector<unsigned> heads = chosen_heads(env.random(), narrow.heads);
    append_heads(program, p, heads, q, k, v, o, pitch, scores);
    std::vector<SoloHead> solos = {solo_head(program, p, 0xc8000, 4, v, pitch, scores),
                                   solo_head(program, p, 0xcc000, 20, v, pitch, scores)};
    for (uint32_t tensor : {o, solos[0].base, solos[1].base}) {
      uint64_t out = images.outputs.take(static_cast<uint64_t>(seq) * pitch);
      program.push_back(instr_store(out, tensor, pitch, seq, pitch, pitch));
    }
    program.push_back(instr_end());
    print_heads("heads of 12 bytes", heads);
    QueuedJob job = queue_program(env, images, 0x3c300, narrow, program, random_valid(env.random(), seq));
    collateral.check_job(job, narrow, "heads of 12 bytes");
    for (const SoloHead& solo : solos) collateral.show_grants(solo, "head of 12 bytes alone");
  }

  // heads of 36 bytes from loaded operands
  {
    const LayerShape wide{40, 576, 16, 32};
    const unsigned seq = wide.seq, h = wide.hidden;
    const uint32_t q = 0x40000, k = 0x60000, v = 0x80000, o = 0xa0000, scores = 0xe0000;
    LayerParams p = random_layer(env.random(), env.build, wide);
    std::vector<uint8_t> table = tables();
    uint64_t table_mem = images.inputs.take(table.size());
    env.poke(table_mem, table.data(), table.size());
    std::vector<Instr> program = {instr_load_param(table_mem, kParamGelu, 512)};
    for (uint32_t tensor : {q, k, v}) {
      std::vector<int8_t> bytes = random_bytes(env.random(), static_cast<size_t>(seq) * h);
      uint64_t source = images.inputs.take(bytes.size());
      env.poke(source, bytes.data(), bytes.size());
      program.push_back(instr_load(source, tensor, h, seq, h, h));
    }
    std::vector<unsigned> heads = chosen_heads(env.random(), wide.heads);
    append_heads(program, p, heads, q, k, v, o, h, scores);
    std::vector<SoloHead> solos = {solo_head(program, p, 0xc0000, 36, v, h, scores),
                                   solo_head(program, p, 0xc8000, 68, v, h, scores)};
    for (uint32_t tensor : {o, solos[0].base, solos[1].base}) {
      uint64_t out = images.outputs.take(static_cast<uint64_t>(seq) * h);
      program.push_back(instr_store(out, tensor, h, seq, h, h));
    }
    program.push_back(instr_end());
    print_heads("heads of 36 bytes", heads);
    QueuedJob job = queue_program(env, images, 0x3c400, wide, program, random_valid(env.random(), seq));
    collateral.check_job(job, wide, "heads of 36 bytes");
    for (const SoloHead& solo : solos) collateral.show_grants(solo, "head of 36 bytes alone");
  }

  // every head of the narrow shape through the output projection
  LayerOptions options;
  options.attention_only = true;
  LayerJob block = layer_job(env, images, 0x3c500, {random_layer(env.random(), env.build, narrow)}, options,
                             random_valid(env.random(), narrow.seq));
  env.report().check(block.fits, "the attention block does not fit the build");
  collateral.check_job(block.job, narrow, "attention block of 16 heads of 12 bytes");
  check_layer_outputs(env, block);
  collateral.finish();
}

// Chunked layers whose keys and values go to memory and come back a group
// of eight heads (12 or 36 bytes each) at a time by 2-D LOADs, with each
// group's output stored into its columns of the attention tensor in memory.
void collateral_spill(Env& env) {
  start(env);
  Images images;
  Collateral collateral(env, images);
  const LayerShape shapes[] = {{64, 192, 16, 384}, {40, 576, 16, 576}};
  const unsigned chunks[] = {24, 16};
  if (!collateral.fill(shapes[0])) return;

  for (unsigned n = 0; n < 2 && env.running(); ++n) {
    const LayerShape& shape = shapes[n];
    LayerParams params = random_layer(env.random(), env.build, shape);
    LayerMemory weights = place_layer_params(env.build, env.both, images.inputs, images.weights, params);
    std::vector<int8_t> input = random_bytes(env.random(), static_cast<size_t>(shape.seq) * shape.hidden);
    uint64_t x_mem = images.inputs.take(input.size());
    env.poke(x_mem, input.data(), input.size());
    uint64_t out_mem = images.outputs.take(input.size());
    SpillMemory spill = take_spill_memory(images.outputs, shape);
    SpillOptions options;
    options.chunk = chunks[n];
    options.kv = KvMode::sliced;
    std::vector<Instr> program;
    SpillBuilder builder(env.build, params, weights, spill, options);
    SpillPlan plan = builder.append(program, x_mem, out_mem);
    if (!env.report().check(plan.fits && plan.sliced, "the sliced layer does not fit the build")) return;
    program.push_back(instr_end());
    std::vector<bool> valid = random_valid(env.random(), shape.seq);
    QueuedJob job = queue_program(env, images, 0x3c600 + n, shape, program, valid);
    std::printf("L %u, hidden %u, %u heads: %zu instructions, chunks of %u rows, heads in groups of %u\n", shape.seq,
                shape.hidden, shape.heads, program.size(), plan.chunk, plan.group_heads);
    std::string what = "layer of " + std::to_string(shape.head_size()) + "-byte heads with sliced keys and values";
    collateral.check_job(job, shape, what.c_str());

    std::vector<int8_t> want = reference_layer(params, input, valid, false);
    std::vector<int8_t> got = read_rows(env, out_mem, shape.seq, shape.hidden, shape.hidden);
    size_t differ = 0;
    for (size_t e = 0; e < want.size(); ++e) differ += got[e] != want[e];
    env.report().check(differ == 0, "%s: %zu of %zu outputs differ from the direct computation", what.c_str(), differ,
                       want.size());
  }
  collateral.finish();
}

CaseEntry collateral_layer_entry("collateral_layer", collateral_layer);
CaseEntry collateral_heads_entry("collateral_heads", collateral_heads);
CaseEntry collateral_spill_entry("collateral_spill", collateral_spill);

}  // namespace
