#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

#include "smn_cases.h"
#include "smn_dump.h"

using namespace smn;

namespace {

// run-time budget of one attention job in array rows
constexpr uint64_t kAttentionBudget = 600000;

uint64_t attention_rows(const Build& build, const LayerShape& shape) {
  unsigned dh = shape.head_size();
  unsigned half = build.pe_mults / 2;
  uint64_t gemms = 4 * gemm_rows(build, shape.seq, shape.hidden, shape.hidden);
  uint64_t qk = static_cast<uint64_t>(shape.seq) * ((dh + half - 1) / half) * ((shape.seq + build.num_pe - 1) / build.num_pe);
  uint64_t av = static_cast<uint64_t>(shape.seq) * ((shape.seq + half - 1) / half) * ((dh + build.num_pe - 1) / build.num_pe);
  return gemms + shape.heads * (qk + av);
}

bool attention_fits(const Build& build, const LayerShape& shape, const LayerOptions& options) {
  Random scratch(1);
  LayerParams params = random_layer(scratch, build, shape);
  LayerMemory memory;
  std::vector<Instr> program;
  return append_layer(program, build, params, memory, 0, 0, options);
}

// a projection, QK, SOFTMAX and AV for every head and the output projection
LayerJob attention_job(Env& env, Images& images, uint32_t tag, const LayerShape& shape, LayerOptions options) {
  options.attention_only = true;
  LayerParams params = random_layer(env.random(), env.build, shape);
  std::vector<bool> valid = random_valid(env.random(), shape.seq);
  std::printf("job 0x%x: L %u, hidden %u, %u heads of %u, %zu valid tokens%s%s\n", tag, shape.seq, shape.hidden,
              shape.heads, shape.head_size(), static_cast<size_t>(std::count(valid.begin(), valid.end(), true)),
              options.in_place_softmax ? ", softmax in place" : "", options.shared_scores ? ", one score buffer" : "");
  return layer_job(env, images, tag, {params}, options, valid);
}

void run_and_check(Env& env, const std::vector<LayerJob>& jobs, uint64_t limit) {
  env.ring_doorbell();
  env.wait_idle(limit);
  env.run_model();
  for (const auto& result : env.results) {
    env.report().check(result.status == kStatusOk, "job 0x%x retired with status %u, first fault 0x%02x at 0x%" PRIx64,
                       result.tag, result.status, result.first.code, result.first.address);
  }
  finish(env);
  for (const auto& job : jobs) check_layer_outputs(env, job);
}

// Shapes over L 8 to 512, hidden 64 to 1,024 and 1 to 16 heads, shrunk
// until the tensors fit the build and the run stays short.
void attn_random(Env& env) {
  start(env);
  Images images;
  std::vector<LayerShape> shapes;
  bool full = env.build.spad_depth >= 2048;
  if (full) {
    shapes.push_back({512, 64, 1, 32});
    shapes.push_back({8, 1024, 16, 32});
  }
  for (int i = 0; i < 5; ++i) {
    LayerShape shape;
    shape.seq = 8 + env.random().below(505);
    shape.hidden = 64 * (1 + env.random().below(16));
    std::vector<unsigned> counts = head_counts(shape.hidden);
    shape.heads = counts[env.random().below(static_cast<uint32_t>(counts.size()))];
    shape.ffn = 32;
    shapes.push_back(shape);
  }

  std::vector<LayerJob> jobs;
  uint32_t tag = 0x20000;
  for (LayerShape shape : shapes) {
    LayerOptions options;
    options.in_place_softmax = env.random().chance(50);
    options.shared_scores = env.random().chance(30);
    auto too_big = [&]() {
      return !attention_fits(env.build, shape, options) || attention_rows(env.build, shape) > kAttentionBudget;
    };
    while (too_big()) {
      if (shape.seq > 8 && (shape.seq > 64 || shape.hidden <= 64 || env.random().chance(50))) {
        shape.seq = std::max(8u, shape.seq * 3 / 4);
      } else if (shape.hidden > 64) {
        shape.hidden -= 64;
        while (shape.hidden % shape.heads) --shape.heads;
      } else if (!options.shared_scores) {
        options.shared_scores = true;
      } else {
        break;
      }
    }
    jobs.push_back(attention_job(env, images, tag++, shape, options));
    env.report().check(jobs.back().fits, "job 0x%x does not fit the build", jobs.back().job.tag);
  }
  run_and_check(env, jobs, 10000000);
}

// head size 36, odd heads starting in the middle of a scratchpad word
void attn_heads36(Env& env) {
  start(env);
  Images images;
  unsigned seq = env.build.spad_depth >= 2048 ? 40 + env.random().below(60) : 24;
  LayerOptions options;
  options.shared_scores = env.build.spad_depth < 2048;
  std::vector<LayerJob> jobs = {attention_job(env, images, 0x21000, {seq, 576, 16, 32}, options)};
  env.report().check(jobs.back().fits, "the job does not fit the build");
  run_and_check(env, jobs, 4000000);
}

// head size 4: hidden 64 in 16 heads
void attn_heads4(Env& env) {
  start(env);
  Images images;
  unsigned seq = env.build.spad_depth >= 2048 ? 33 + env.random().below(96) : 48;
  LayerOptions options;
  options.in_place_softmax = false;
  options.shared_scores = env.build.spad_depth < 2048;
  std::vector<LayerJob> jobs = {attention_job(env, images, 0x22000, {seq, 64, 16, 32}, options)};
  env.report().check(jobs.back().fits, "the job does not fit the build");
  run_and_check(env, jobs, 4000000);
}

// L not a multiple of 8, with keys that end mid-word
void attn_odd_length(Env& env) {
  start(env);
  Images images;
  std::vector<LayerJob> jobs;
  uint32_t tag = 0x23000;
  for (unsigned seq : {13u, 37u, 9u}) {
    LayerOptions options;
    options.in_place_softmax = seq != 37;
    jobs.push_back(attention_job(env, images, tag++, {seq, 128, 2, 32}, options));
  }
  run_and_check(env, jobs, 2000000);
}

// rows of scores written by LOAD, turned into probabilities and stored
struct SoftmaxJob {
  QueuedJob job;
  unsigned seq = 0;
  unsigned rows = 0;
  std::vector<int8_t> scores;
  uint64_t p_mem = 0;
  unsigned pitch = 0;
};

SoftmaxJob softmax_job(Env& env, Images& images, uint32_t tag, unsigned seq, const std::vector<int8_t>& scores,
                       const std::vector<bool>& valid, bool in_place) {
  SoftmaxJob out;
  out.seq = seq;
  out.rows = static_cast<unsigned>(scores.size() / seq);
  out.scores = scores;
  out.pitch = row_pitch(seq);
  uint64_t s_mem = images.inputs.take(static_cast<uint64_t>(out.rows) * out.pitch);
  for (unsigned i = 0; i < out.rows; ++i) env.poke(s_mem + i * out.pitch, &scores[static_cast<size_t>(i) * seq], seq);
  out.p_mem = images.outputs.take(static_cast<uint64_t>(out.rows) * out.pitch);
  uint64_t tables = images.inputs.take(256);
  std::vector<uint8_t> exp = exp_table();
  env.poke(tables, exp.data(), exp.size());

  SpadPlanner planner(env.build);
  uint32_t s = planner.take(SpadPlanner::tensor_bytes(out.rows, out.pitch, out.pitch));
  uint32_t p = in_place ? s : planner.take(SpadPlanner::tensor_bytes(out.rows, out.pitch, out.pitch), {s});
  env.report().check(planner.ok(), "softmax job 0x%x does not fit the build", tag);
  std::vector<Instr> program = {
      instr_load_param(tables, kParamExp, 256),
      instr_load(s_mem, s, out.pitch, out.rows, out.pitch, out.pitch),
      instr_softmax(s, p, out.pitch, out.pitch, out.rows == seq ? 0 : out.rows),
      instr_store(out.p_mem, p, out.pitch, out.rows, out.pitch, out.pitch),
      instr_end(),
  };
  out.job = queue_program(env, images, tag, {seq, 64, 1, 32}, program, valid);
  return out;
}

void dump_softmax(Env& env, FILE* file, const SoftmaxJob& job) {
  std::vector<int> mask(job.job.valid.begin(), job.job.valid.end());
  for (unsigned i = 0; i < job.rows; ++i) {
    std::vector<int8_t> scores(job.scores.begin() + static_cast<size_t>(i) * job.seq,
                               job.scores.begin() + static_cast<size_t>(i + 1) * job.seq);
    std::vector<int> probs(job.seq);
    for (unsigned j = 0; j < job.seq; ++j) probs[j] = env.mem.memory.read8(job.p_mem + static_cast<uint64_t>(i) * job.pitch + j);
    std::fprintf(file, "softmax %u\n", job.seq);
    dump_array(file, "s", scores);
    dump_array(file, "valid", mask);
    dump_array(file, "p", probs);
  }
}

// Rows masked down to one token, rows whose valid keys all have one score
// (at -128, 0 and 127 among others), and the same with R below L.
void softmax_edges(Env& env) {
  start(env);
  Images images;
  std::vector<SoftmaxJob> jobs;
  uint32_t tag = 0x24000;
  for (unsigned seq : {64u, 29u, 512u}) {
    std::vector<bool> one(seq, false);
    unsigned token = env.random().below(seq);
    one[token] = true;
    std::vector<int8_t> scores = random_bytes(env.random(), static_cast<size_t>(seq) * 6);
    jobs.push_back(softmax_job(env, images, tag++, seq, scores, one, true));
    std::printf("job 0x%x: L %u, token %u alone\n", jobs.back().job.tag, seq, token);

    std::vector<bool> valid = random_valid(env.random(), seq);
    std::vector<int8_t> flat(static_cast<size_t>(seq) * 6);
    const int levels[6] = {-128, 127, 0, -1, static_cast<int>(env.random().below(256)) - 128, 77};
    for (unsigned i = 0; i < 6; ++i) {
      for (unsigned j = 0; j < seq; ++j) {
        flat[static_cast<size_t>(i) * seq + j] = valid[j] ? static_cast<int8_t>(levels[i]) : random_int8(env.random());
      }
    }
    jobs.push_back(softmax_job(env, images, tag++, seq, flat, valid, seq != 29));
  }
  env.ring_doorbell();
  env.wait_idle(1000000);
  env.run_model();
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "softmax job status");
  finish(env);

  // the arithmetic gives these exactly
  std::vector<uint8_t> exp = exp_table();
  for (size_t n = 0; n < jobs.size(); ++n) {
    const SoftmaxJob& job = jobs[n];
    unsigned count = static_cast<unsigned>(std::count(job.job.valid.begin(), job.job.valid.end(), true));
    uint64_t each = std::min<uint64_t>(255, (exp[0] * ((1ull << 24) / (exp[0] * count)) + (1ull << 15)) >> 16);
    bool exact = true;
    for (unsigned i = 0; i < job.rows; ++i) {
      for (unsigned j = 0; j < job.seq; ++j) {
        uint8_t got = env.mem.memory.read8(job.p_mem + static_cast<uint64_t>(i) * job.pitch + j);
        exact = exact && got == (job.job.valid[j] ? each : 0);
      }
    }
    env.report().check(exact, "job 0x%x: %u valid keys of one score must each get %" PRIu64 " and the rest 0",
                       job.job.tag, count, each);
  }
}

// The design's probabilities against a float64 softmax of the same scores
// and mask, by dv/scripts/check_nonlinear.py.
void softmax_accuracy(Env& env) {
  start(env);
  Images images;
  std::vector<SoftmaxJob> jobs;
  uint32_t tag = 0x25000;
  for (unsigned seq : {512u, 200u, 64u, 37u, 8u}) {
    unsigned rows = std::min(seq, 96u);
    std::vector<int8_t> scores(static_cast<size_t>(rows) * seq);
    for (unsigned i = 0; i < rows; ++i) {
      unsigned spread = 1 + env.random().below(128);
      int centre = static_cast<int>(env.random().below(256)) - 128;
      for (unsigned j = 0; j < seq; ++j) {
        int value = centre + static_cast<int>(env.random().below(2 * spread + 1)) - static_cast<int>(spread);
        scores[static_cast<size_t>(i) * seq + j] = static_cast<int8_t>(std::max(-128, std::min(127, value)));
      }
    }
    jobs.push_back(softmax_job(env, images, tag++, seq, scores, random_valid(env.random(), seq), env.random().chance(50)));
  }
  env.ring_doorbell();
  env.wait_idle(2000000);
  env.run_model();
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "softmax job status");
  finish(env);
  FILE* file = std::fopen("softmax_rows.txt", "w");
  if (!env.report().check(file != nullptr, "cannot write softmax_rows.txt")) return;
  std::fprintf(file, "exp_scale 0.0625\n");
  for (const auto& job : jobs) dump_softmax(env, file, job);
  env.report().check(std::fclose(file) == 0, "softmax_rows.txt written");
}

// unsigned probabilities of 128 to 255 against values of -128 and others
void av_unsigned(Env& env) {
  start(env);
  Images images;
  const unsigned seq = 48, hidden = 128, heads = 2, dh = 64, pitch = 64;
  std::vector<uint8_t> probs(static_cast<size_t>(seq) * pitch);
  for (auto& value : probs) value = static_cast<uint8_t>(128 + env.random().below(128));
  std::vector<int8_t> values(static_cast<size_t>(seq) * hidden, -128);
  for (unsigned j = 0; j < seq; ++j) {
    for (unsigned d = dh; d < hidden; ++d) values[j * hidden + d] = env.random().chance(50) ? -128 : random_int8(env.random());
  }
  uint64_t p_mem = images.inputs.take(probs.size());
  uint64_t v_mem = images.inputs.take(values.size());
  uint64_t o_mem = images.outputs.take(static_cast<uint64_t>(seq) * hidden);
  env.poke(p_mem, probs.data(), probs.size());
  env.poke(v_mem, values.data(), values.size());

  // both heads with a factor that keeps the sums inside int8
  const int32_t factor = -1;
  const unsigned shift = 15;
  std::vector<Instr> program = {instr_load(p_mem, 0x40000, pitch, seq, pitch, pitch),
                                instr_load(v_mem, 0x60000, hidden, seq, hidden, hidden)};
  for (unsigned head = 0; head < heads; ++head) {
    program.push_back(instr_av({0x40000, 0x80000 + head * dh, 0x60000 + head * dh, dh, pitch, hidden, factor, shift, 0}));
  }
  program.push_back(instr_store(o_mem, 0x80000, hidden, seq, hidden, hidden));
  program.push_back(instr_end());
  queue_program(env, images, 0x26000, {seq, hidden, heads, 32}, program, std::vector<bool>(seq, true));
  env.ring_doorbell();
  env.wait_idle(400000);
  env.run_model();
  env.report().check_eq(env.results.at(0).status, kStatusOk, "AV job status");
  finish(env);

  // an unsigned operand read as signed would turn these sums positive
  unsigned wrong = 0;
  for (unsigned i = 0; i < seq; ++i) {
    int64_t acc = 0;
    for (unsigned j = 0; j < seq; ++j) acc += static_cast<int64_t>(probs[i * pitch + j]) * -128;
    int64_t want = sat8(rhaz(static_cast<int128>(acc) * factor, shift));
    for (unsigned d = 0; d < dh; ++d) {
      if (static_cast<int8_t>(env.mem.memory.read8(o_mem + i * hidden + d)) != want) ++wrong;
    }
  }
  env.report().check(wrong == 0, "%u outputs of P times V of -128 differ from the direct sums", wrong);
}

// QK, SOFTMAX and AV of the target layer's four heads, after a job that
// loads Q, K and V and before one that stores the results
void attn_cycles(Env& env) {
  start(env);
  slow_memory(env);
  Images images;
  const LayerShape shape{64, 256, 4, 1024};
  const unsigned seq = shape.seq, h = shape.hidden, dh = shape.head_size(), s_pitch = 64;
  std::vector<int8_t> qkv = random_bytes(env.random(), 3ull * seq * h);
  uint64_t qkv_mem = images.inputs.take(qkv.size());
  env.poke(qkv_mem, qkv.data(), qkv.size());
  uint64_t tables = images.inputs.take(256);
  std::vector<uint8_t> exp = exp_table();
  env.poke(tables, exp.data(), exp.size());
  std::vector<bool> valid = random_valid(env.random(), seq);

  // Q, K, V and the attention output in groups of their own, and the scores
  // of even and odd heads in two more, so that the softmax of one head and
  // the array's work on the next do not share banks
  const uint32_t q = 0x40000, k = 0x60000, v = 0x80000, o = 0xc0000;
  const uint32_t s_groups[2] = {0xa0000, 0xe0000};
  auto scores_at = [&](unsigned head) { return s_groups[head % 2] + head / 2 * seq * s_pitch; };
  std::vector<Instr> load = {instr_load_param(tables, kParamExp, 256), instr_load(qkv_mem, q, h, seq, h, h),
                             instr_load(qkv_mem + seq * h, k, h, seq, h, h),
                             instr_load(qkv_mem + 2ull * seq * h, v, h, seq, h, h), instr_end()};
  std::vector<Instr> attention;
  Random scales(env.report().seed());
  LayerParams params = random_layer(scales, env.build, shape);
  auto scores_of = [&](unsigned head) {
    uint32_t scores = scores_at(head);
    attention.push_back(instr_qk({q + head * dh, scores, k + head * dh, dh, h, s_pitch, params.qk_factor, params.qk_shift, 0}));
    attention.push_back(instr_softmax(scores, scores, s_pitch, s_pitch));
  };
  // each head has its own scores, so QK of the next head goes ahead of AV of this one
  scores_of(0);
  for (unsigned head = 0; head < shape.heads; ++head) {
    if (head + 1 < shape.heads) scores_of(head + 1);
    uint32_t scores = scores_at(head);
    attention.push_back(instr_av({scores, o + head * dh, v + head * dh, dh, s_pitch, h, params.av_factor, params.av_shift, 0}));
  }
  attention.push_back(instr_end());
  uint64_t o_mem = images.outputs.take(static_cast<uint64_t>(seq) * h);
  const unsigned pairs = shape.heads / 2;
  uint64_t p_mem = images.outputs.take(static_cast<uint64_t>(shape.heads) * seq * s_pitch);
  std::vector<Instr> store = {instr_store(o_mem, o, h, seq, h, h)};
  for (unsigned parity = 0; parity < 2; ++parity) {
    uint64_t p_part = p_mem + static_cast<uint64_t>(parity) * pairs * seq * s_pitch;
    store.push_back(instr_store(p_part, s_groups[parity], s_pitch, pairs * seq, s_pitch, s_pitch));
  }
  store.push_back(instr_end());

  QueuedJob empty = queue_program(env, images, 0x27000, shape, {instr_end()}, valid);
  queue_program(env, images, 0x27001, shape, load, valid);
  QueuedJob timed = queue_program(env, images, 0x27002, shape, attention, valid);
  queue_program(env, images, 0x27003, shape, store, valid);
  env.ring_doorbell();
  env.wait_idle(1000000);
  env.run_model();
  for (const auto& result : env.results) env.report().check_eq(result.status, kStatusOk, "job status");
  finish(env);

  uint32_t empty_cycles = env.mem.memory.read32(env.slot_address(empty.slot) + 0x2c);
  uint32_t timed_cycles = env.mem.memory.read32(env.slot_address(timed.slot) + 0x2c);
  env.report().check(timed_cycles > empty_cycles, "record cycles of the attention job %u, of an empty job %u", timed_cycles,
                     empty_cycles);
  std::printf("attention of L %u, hidden %u, %u heads: %u cycles in the record, %u for an empty job, "
              "so %u for QK, SOFTMAX and AV (plan: about 4,400)\n",
              seq, h, shape.heads, timed_cycles, empty_cycles, timed_cycles - empty_cycles);
}

// Attention steps whose ranges reach rows a smaller build lacks. Each is
// legal in every build, so the full-depth build runs them.
void attn_nofit(Env& env) {
  start(env);
  Images images;
  const unsigned seq = 16, h = 128, heads = 2, dh = 64;
  bool small = env.build.spad_depth < 2048;
  uint32_t last_rows = 64 * env.build.spad_depth;
  uint64_t tables = images.inputs.take(512);
  std::vector<uint8_t> bytes = gelu_table();
  std::vector<uint8_t> exp = exp_table();
  bytes.insert(bytes.end(), exp.begin(), exp.end());
  env.poke(tables, bytes.data(), bytes.size());
  std::vector<int8_t> data = random_bytes(env.random(), 4ull * seq * h);
  uint64_t data_mem = images.inputs.take(data.size());
  env.poke(data_mem, data.data(), data.size());

  // near the last built row of groups 2 and 3
  uint32_t deep = 0x40000 + last_rows - 4 * 64;
  uint32_t deeper = 0x60000 + last_rows - 4 * 64;
  std::vector<Instr> steps = {
      instr_qk({0x80000, deep, 0xa0000, dh, h, 32, 3, 12, 0}),
      instr_qk({0x80000, 0xc0000, deeper + dh, dh, h, 32, 3, 12, 1}),
      instr_av({deep, 0xc0000, 0xa0000 + 4, dh, 32, h, 1, 8, 0}),
      instr_av({0xc0000, deeper + 4, 0xa0000, dh, 32, h, 1, 8, 3}),
      instr_softmax(0x80000, deep, 32, 32),
      instr_softmax(deeper, deeper, 64, 64, 5),
      instr_layernorm({0x80000, deep, 0x200, 0x280, h, h, 33, 3}),
      instr_layernorm({deeper, deeper, 0x200, 0x280, h, h, 33, 0}),
  };
  // +step=N keeps step N (from 1) alone, to tell which one a failure belongs to
  uint64_t only = plusarg_u64(env.context(), "step", 0);
  if (only) steps = {steps.at(only - 1)};
  std::vector<QueuedJob> jobs;
  uint32_t tag = 0x28000;
  for (const Instr& step : steps) {
    std::vector<Instr> program = {instr_load_param(tables, kParamGelu, 512),
                                  instr_load(data_mem, 0x80000, h, seq, h, h),
                                  instr_load(data_mem + seq * h, 0xa0000, h, seq, h, h),
                                  step,
                                  instr_end()};
    jobs.push_back(queue_program(env, images, tag++, {seq, h, heads, 32}, program, random_valid(env.random(), seq)));
  }
  env.ring_doorbell();
  env.wait_idle(1000000);
  env.run_model();
  for (size_t i = 0; i < jobs.size(); ++i) {
    const JobResult& result = env.results.at(i);
    if (small) {
      env.report().check(result.status == kStatusRejected && result.first.code == kEvNoFit &&
                             result.first.address == jobs[i].prog + 3 * kInstrBytes,
                         "step %zu past the built rows: status %u, code 0x%02x at 0x%" PRIx64, i, result.status,
                         result.first.code, result.first.address);
    } else {
      env.report().check_eq(result.status, kStatusOk, "step near the last row of a group");
    }
  }
  finish(env);
}

// Every operand of QK, AV, SOFTMAX and LAYERNORM in turn runs from the last
// rows of one group into the next, which the default build allows, and
// rows of LAYERNORM, Q and O straddle the boundary.
void attn_group_cross(Env& env) {
  start(env);
  Images images;
  const unsigned seq = 24, h = 128, heads = 2, dh = 64, s_pitch = 32;
  uint64_t tables = images.inputs.take(512);
  std::vector<uint8_t> bytes = gelu_table();
  std::vector<uint8_t> exp = exp_table();
  bytes.insert(bytes.end(), exp.begin(), exp.end());
  env.poke(tables, bytes.data(), bytes.size());
  std::vector<int8_t> norms = random_bytes(env.random(), 2 * h);
  uint64_t norm_mem = images.inputs.take(norms.size());
  env.poke(norm_mem, norms.data(), norms.size());

  // a tensor of L rows of pitch bytes that starts eight rows before the end of a group
  auto across = [&](unsigned group, unsigned pitch) { return (group << 17) - 8 * pitch; };
  uint32_t q = 0x40000, k = 0x60000, v = 0x80000, s = 0xa0000, o = 0xc0000;
  Random scales(env.report().seed());
  LayerParams params = random_layer(scales, env.build, {seq, h, heads, 32});
  std::vector<std::vector<Instr>> cases = {
      {instr_qk({across(3, h), s, k + dh, dh, h, s_pitch, params.qk_factor, params.qk_shift, 0})},
      {instr_qk({q + dh, 0xe0000, across(5, h), dh, h, s_pitch, params.qk_factor, params.qk_shift, 0})},
      {instr_qk({q, across(7, s_pitch), k, dh, h, s_pitch, params.qk_factor, params.qk_shift, 0})},
      {instr_qk({q, 0xe0000, (5 << 17) - h - dh, dh, h, s_pitch, params.qk_factor, params.qk_shift, 1})},
      {instr_av({across(3, s_pitch), o, v + dh, dh, s_pitch, h, params.av_factor, params.av_shift, 0})},
      {instr_av({s, o + dh, across(4, h), dh, s_pitch, h, params.av_factor, params.av_shift, 0})},
      {instr_av({s, across(7, h) + dh, v, dh, s_pitch, h, params.av_factor, params.av_shift, 0})},
      {instr_softmax(across(3, s_pitch), across(3, s_pitch), s_pitch, s_pitch)},
      {instr_softmax(s, across(7, s_pitch), s_pitch, s_pitch)},
      {instr_layernorm({across(4, h), across(4, h), 0x200, 0x200 + h, h, h, 33, 0})},
      {instr_layernorm({q, across(7, h), 0x200, 0x200 + h, h, h, 33, 0})},
      // a row that straddles the boundary
      {instr_layernorm({(4 << 17) - 64, (4 << 17) - 64, 0x200, 0x200 + h, h, h, 33, 0})},
      {instr_qk({(3 << 17) - 32, s, k + dh, dh, h, s_pitch, params.qk_factor, params.qk_shift, 0})},
      {instr_av({s, (7 << 17) - 32, v + dh, dh, s_pitch, h, params.av_factor, params.av_shift, 0})},
  };
  uint64_t only = plusarg_u64(env.context(), "step", 0);
  if (only) cases = {cases.at(only - 1)};

  // operands are loaded where each step reads them, then the step's output region is stored
  std::vector<QueuedJob> jobs;
  uint32_t tag = 0x2a000;
  for (const auto& steps : cases) {
    const Instr& step = steps.front();
    std::vector<Instr> program = {instr_load_param(tables, kParamGelu, 512), instr_load_param(norm_mem, 0x200, 2 * h)};
    uint8_t opcode = step.word[0] & 0xff;
    std::vector<std::pair<uint32_t, unsigned>> inputs;  // address, row pitch
    uint32_t out = step.word[4] & 0x1fffff;
    unsigned out_pitch = opcode == kOpQk ? s_pitch : opcode == kOpAv ? h : step.word[7] >> 16;
    unsigned out_bytes = opcode == kOpQk || opcode == kOpSoftmax ? s_pitch : h;
    if (opcode == kOpQk || opcode == kOpAv) {
      inputs = {{step.word[3] & ~31u, opcode == kOpQk ? h : s_pitch}, {step.word[5] & ~31u, h}};
    } else {
      inputs = {{step.word[3] & ~31u, step.word[7] & 0xffff}};
    }
    if (opcode == kOpAv) out &= ~31u;
    for (const auto& input : inputs) {
      std::vector<int8_t> data = random_bytes(env.random(), static_cast<size_t>(seq) * input.second);
      uint64_t mem = images.inputs.take(data.size());
      env.poke(mem, data.data(), data.size());
      program.push_back(instr_load(mem, input.first, input.second, seq, input.second, input.second));
    }
    program.push_back(step);
    uint64_t out_mem = images.outputs.take(static_cast<uint64_t>(seq) * out_pitch);
    program.push_back(instr_store(out_mem, out & ~31u, out_bytes, seq, out_pitch, out_pitch));
    program.push_back(instr_end());
    jobs.push_back(queue_program(env, images, tag++, {seq, h, heads, 32}, program, random_valid(env.random(), seq)));
  }
  env.ring_doorbell();
  env.wait_idle(1000000);
  env.run_model();
  for (size_t i = 0; i < env.results.size(); ++i) {
    const JobResult& result = env.results[i];
    env.report().check(result.status == kStatusOk, "step %zu across a group boundary: status %u, code 0x%02x at 0x%" PRIx64,
                       only ? only : i + 1, result.status, result.first.code, result.first.address);
  }
  finish(env);
}

// A LOAD or STORE whose rows sit in two groups: its range runs through
// the rows between them, which a smaller build does not have.
void copy_range(Env& env) {
  start(env);
  Images images;
  bool small = env.build.spad_depth < 2048;
  std::vector<int8_t> data = random_bytes(env.random(), 64);
  uint64_t source = images.inputs.take(data.size());
  env.poke(source, data.data(), data.size());
  uint64_t target = images.outputs.take(data.size());
  std::vector<std::vector<Instr>> programs = {
      {instr_load(source, 0x40000, 32, 2, 32, 0x20000), instr_end()},
      {instr_load(source, 0x40000, 32, 2, 32, 64), instr_store(target, 0x40000, 32, 2, 32, 0x20000), instr_end()},
      {instr_load(source, 0x40000, 32, 2, 32, 64 * 128), instr_store(target, 0x40000, 32, 2, 32, 64 * 128), instr_end()},
  };
  std::vector<QueuedJob> jobs;
  for (size_t i = 0; i < programs.size(); ++i) {
    jobs.push_back(queue_program(env, images, 0x2b000 + static_cast<uint32_t>(i), {8, 64, 1, 32}, programs[i],
                                 std::vector<bool>(8, true)));
  }
  env.ring_doorbell();
  env.wait_idle(200000);
  env.run_model();
  env.report().check_eq(env.results.at(0).status, small ? kStatusRejected : kStatusOk, "LOAD into two groups");
  env.report().check_eq(env.results.at(1).status, small ? kStatusRejected : kStatusOk, "STORE from two groups");
  if (small) {
    env.report().check_eq(env.results.at(0).first.code, kEvNoFit, "LOAD into two groups");
    env.report().check_eq(env.results.at(1).first.address, jobs[1].prog + kInstrBytes, "NO_FIT at the STORE");
  }
  env.report().check_eq(env.results.at(2).status, kStatusOk, "rows within the built rows of one group");
  finish(env);
}

// QK and AV of every head on loaded operands, R drawn per step, with the
// probabilities loaded rather than computed
void qk_av_random(Env& env) {
  start(env);
  Images images;
  bool full = env.build.spad_depth >= 2048;
  uint32_t tag = 0x29000;
  for (unsigned n = 0; n < 3; ++n) {
    LayerShape shape;
    shape.seq = 8 + env.random().below(full ? 250 : 56);
    shape.hidden = 64 * (1 + env.random().below(full ? 12 : 4));
    std::vector<unsigned> counts = head_counts(shape.hidden);
    shape.heads = counts[env.random().below(static_cast<uint32_t>(counts.size()))];
    shape.ffn = 32;
    // Q, K, V, P, S and O, with fewer rows until they fit the build
    struct Place {
      uint32_t q, k, v, p, s, o;
    };
    auto place = [&](SpadPlanner& planner, unsigned rows) {
      unsigned h = shape.hidden, pitch = row_pitch(rows);
      Place at;
      at.q = planner.take(SpadPlanner::tensor_bytes(rows, h, h));
      at.k = planner.take(SpadPlanner::tensor_bytes(rows, h, h), {at.q});
      at.v = planner.take(SpadPlanner::tensor_bytes(rows, h, h), {at.q, at.k});
      at.p = planner.take(SpadPlanner::tensor_bytes(rows, pitch, pitch), {at.v});
      at.s = planner.take(SpadPlanner::tensor_bytes(rows, pitch, pitch), {at.q, at.k});
      at.o = planner.take(SpadPlanner::tensor_bytes(rows, h, h), {at.p, at.v});
      return at;
    };
    for (;;) {
      SpadPlanner trial(env.build);
      place(trial, shape.seq);
      if (trial.ok() || shape.seq == 8) break;
      shape.seq = std::max(8u, shape.seq * 3 / 4);
    }
    unsigned seq = shape.seq, h = shape.hidden, dh = shape.head_size(), s_pitch = row_pitch(seq);
    std::vector<int8_t> qkv = random_bytes(env.random(), 3ull * seq * h);
    std::vector<int8_t> probs = random_bytes(env.random(), static_cast<size_t>(seq) * s_pitch);
    uint64_t qkv_mem = images.inputs.take(qkv.size());
    uint64_t p_mem = images.inputs.take(probs.size());
    env.poke(qkv_mem, qkv.data(), qkv.size());
    env.poke(p_mem, probs.data(), probs.size());

    SpadPlanner planner(env.build);
    Place at = place(planner, seq);
    const uint32_t q = at.q, k = at.k, v = at.v, p = at.p, s = at.s, o = at.o;
    env.report().check(planner.ok(), "job %u does not fit the build", n);

    Random scales(env.report().seed() + n);
    LayerParams params = random_layer(scales, env.build, shape);
    uint64_t s_mem = images.outputs.take(static_cast<uint64_t>(shape.heads) * seq * s_pitch);
    uint64_t o_mem = images.outputs.take(static_cast<uint64_t>(seq) * h);
    std::vector<Instr> program = {instr_load(qkv_mem, q, h, seq, h, h), instr_load(qkv_mem + seq * h, k, h, seq, h, h),
                                  instr_load(qkv_mem + 2ull * seq * h, v, h, seq, h, h),
                                  instr_load(p_mem, p, s_pitch, seq, s_pitch, s_pitch)};
    for (unsigned head = 0; head < shape.heads; ++head) {
      unsigned rows = env.random().chance(50) ? 0 : 1 + env.random().below(seq);
      unsigned first = rows ? env.random().below(seq - rows + 1) : 0;
      int32_t factor = env.random().chance(20) ? -params.qk_factor : params.qk_factor;
      program.push_back(instr_qk({q + first * h + head * dh, s + first * s_pitch, k + head * dh, dh, h, s_pitch, factor,
                                  params.qk_shift, rows}));
      program.push_back(instr_store(s_mem + static_cast<uint64_t>(head) * seq * s_pitch, s, s_pitch, seq, s_pitch, s_pitch));
      rows = env.random().chance(50) ? 0 : 1 + env.random().below(seq);
      first = rows ? env.random().below(seq - rows + 1) : 0;
      program.push_back(instr_av({p + first * s_pitch, o + first * h + head * dh, v + head * dh, dh, s_pitch, h,
                                  params.av_factor, params.av_shift, rows}));
    }
    program.push_back(instr_store(o_mem, o, h, seq, h, h));
    program.push_back(instr_end());
    std::printf("job 0x%x: L %u, hidden %u, %u heads of %u\n", tag, seq, h, shape.heads, dh);
    queue_program(env, images, tag++, shape, program, random_valid(env.random(), seq));
  }
  env.ring_doorbell();
  env.wait_idle(4000000);
  env.run_model();
  for (const auto& result : env.results) {
    env.report().check(result.status == kStatusOk, "job 0x%x retired with status %u, first fault 0x%02x at 0x%" PRIx64,
                       result.tag, result.status, result.first.code, result.first.address);
  }
  finish(env);
}

CaseEntry attn_random_entry("attn_random", attn_random);
CaseEntry attn_heads36_entry("attn_heads36", attn_heads36);
CaseEntry attn_heads4_entry("attn_heads4", attn_heads4);
CaseEntry attn_odd_length_entry("attn_odd_length", attn_odd_length);
CaseEntry softmax_edges_entry("softmax_edges", softmax_edges);
CaseEntry softmax_accuracy_entry("softmax_accuracy", softmax_accuracy);
CaseEntry av_unsigned_entry("av_unsigned", av_unsigned);
CaseEntry attn_cycles_entry("attn_cycles", attn_cycles);
CaseEntry attn_nofit_entry("attn_nofit", attn_nofit);
CaseEntry qk_av_random_entry("qk_av_random", qk_av_random);
CaseEntry attn_group_cross_entry("attn_group_cross", attn_group_cross);
CaseEntry copy_range_entry("copy_range", copy_range);

}  // namespace
