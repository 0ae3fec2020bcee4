#ifndef SMN_LAYER_H
#define SMN_LAYER_H

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <initializer_list>
#include <vector>

#include "smn_arith.h"
#include "smn_image.h"
#include "smn_jobs.h"
#include "smn_tb.h"

namespace smn {

// Scratchpad space as a program plans it. Each tensor goes into the group
// with the most room, away from the groups named, so that the operands of a
// step sit in different groups. In a smaller build a tensor must stay within
// the built rows of one group; in a full-depth build a tensor larger than a
// group takes a run of empty groups.
class SpadPlanner {
 public:
  explicit SpadPlanner(const Build& build)
      : group_bytes_(64ull * build.spad_depth), full_(build.spad_depth >= 2048), used_(8, 0) {}

  static uint64_t tensor_bytes(unsigned rows, unsigned row_bytes, unsigned pitch) {
    return static_cast<uint64_t>(rows - 1) * pitch + row_bytes;
  }

  uint32_t take(uint64_t bytes, std::initializer_list<uint32_t> apart = {}) {
    bytes = (bytes + 63) / 64 * 64;
    if (bytes <= group_bytes_) {
      int best = -1;
      bool best_apart = false;
      for (unsigned group = kFirstGroup; group <= kLastGroup; ++group) {
        if (used_[group] + bytes > group_bytes_) continue;
        bool is_apart = true;
        for (uint32_t address : apart) is_apart = is_apart && (address >> 17) != group;
        if (best < 0 || (is_apart && !best_apart) || (is_apart == best_apart && used_[group] < used_[best])) {
          best = static_cast<int>(group);
          best_apart = is_apart;
        }
      }
      if (best >= 0) {
        uint32_t address = (static_cast<uint32_t>(best) << 17) + static_cast<uint32_t>(used_[best]);
        used_[best] += bytes;
        return address;
      }
    } else if (full_) {
      uint64_t groups = (bytes + group_bytes_ - 1) / group_bytes_;
      for (unsigned first = kFirstGroup; first + groups - 1 <= kLastGroup; ++first) {
        bool empty = true;
        for (unsigned group = first; group < first + groups; ++group) empty = empty && used_[group] == 0;
        if (!empty) continue;
        for (unsigned group = first; group < first + groups; ++group) used_[group] = group_bytes_;
        used_[first + groups - 1] = bytes - (groups - 1) * group_bytes_;
        return first << 17;
      }
    }
    ok_ = false;
    return kSpadActBase;
  }

  bool ok() const { return ok_; }

 private:
  static constexpr unsigned kFirstGroup = 2;
  static constexpr unsigned kLastGroup = 7;
  uint64_t group_bytes_;
  bool full_;
  std::vector<uint64_t> used_;
  bool ok_ = true;
};

struct LayerShape {
  unsigned seq = 64;
  unsigned hidden = 256;
  unsigned heads = 4;
  unsigned ffn = 1024;
  unsigned head_size() const { return hidden / heads; }
};

// weights, scales and norms of one encoder layer; the x of each GEMM case is unused
struct LayerParams {
  LayerShape shape;
  GemmCase q, k, v, out, up, down;
  int32_t qk_factor = 1;
  unsigned qk_shift = 0;
  int32_t av_factor = 1;
  unsigned av_shift = 0;
  std::vector<int8_t> gamma1, beta1, gamma2, beta2;
  unsigned ln1_shift = 33;
  unsigned ln2_shift = 33;
};

// blocks per sub-stage, at most what one weight half of the build holds
inline unsigned stage_blocks(Random& random, const Build& build, unsigned k) {
  unsigned drawn = 1 + random.below(4);
  unsigned fit = static_cast<unsigned>(64ull * build.spad_depth / weight_payload_bytes(build, k));
  return std::max(1u, std::min(drawn, fit));
}

// Scales are set so that scores spread over a few units of the exponential
// table and every stage keeps a useful range, with a few clipped elements.
inline LayerParams random_layer(Random& random, const Build& build, const LayerShape& shape) {
  LayerParams p;
  p.shape = shape;
  unsigned h = shape.hidden;
  unsigned f = shape.ffn;
  auto gemm = [&](unsigned k, unsigned n, bool gelu, bool residual) {
    GemmCase c = random_gemm(random, 1, k, n, gelu, residual);
    c.blocks_per_stage = stage_blocks(random, build, k);
    return c;
  };
  p.q = gemm(h, h, false, false);
  p.k = gemm(h, h, false, false);
  p.v = gemm(h, h, false, false);
  p.out = gemm(h, h, false, true);
  p.up = gemm(h, f, true, false);
  p.down = gemm(f, h, false, true);

  double dh = shape.head_size();
  p.qk_shift = 22 + random.below(4);
  double score = 16.0 + random.below(32);
  p.qk_factor = static_cast<int32_t>(std::ldexp(score / (70.0 * 70.0 * std::sqrt(dh)), static_cast<int>(p.qk_shift)));
  p.qk_factor = std::max(1, p.qk_factor);
  p.av_shift = 12 + random.below(4);
  p.av_factor = static_cast<int32_t>(std::ldexp((0.7 + 0.1 * random.below(7)) / 256.0, static_cast<int>(p.av_shift)));
  if (random.chance(20)) p.av_factor = -p.av_factor;

  for (auto* vector : {&p.gamma1, &p.beta1, &p.gamma2, &p.beta2}) vector->resize(h);
  for (unsigned i = 0; i < h; ++i) {
    p.gamma1[i] = random_int8(random);
    p.gamma2[i] = random_int8(random);
    p.beta1[i] = static_cast<int8_t>(static_cast<int>(random.below(129)) - 64);
    p.beta2[i] = static_cast<int8_t>(static_cast<int>(random.below(129)) - 64);
  }
  p.ln1_shift = 32 + random.below(3);
  p.ln2_shift = 32 + random.below(3);
  return p;
}

// memory that holds a layer's tables, norms and weight blocks
struct LayerMemory {
  uint64_t tables = 0;  // GELU then exponential table, 512 bytes
  uint64_t norms = 0;   // gamma1, beta1, gamma2 and beta2, H bytes each
  uint64_t q = 0, k = 0, v = 0, out = 0, up = 0, down = 0;
};

// parameter store offsets the layer programs use
constexpr uint32_t kParamNorms = kParamFree;

template <class Mem>
LayerMemory place_layer_params(const Build& build, Mem& memory, Allocator& inputs, Allocator& weights,
                               const LayerParams& p) {
  LayerMemory m;
  std::vector<uint8_t> tables = gelu_table();
  std::vector<uint8_t> exp = exp_table();
  tables.insert(tables.end(), exp.begin(), exp.end());
  m.tables = inputs.take(tables.size());
  memory.write(m.tables, tables.data(), tables.size());

  unsigned h = p.shape.hidden;
  m.norms = inputs.take(4ull * h);
  memory.write(m.norms, p.gamma1.data(), h);
  memory.write(m.norms + h, p.beta1.data(), h);
  memory.write(m.norms + 2 * h, p.gamma2.data(), h);
  memory.write(m.norms + 3 * h, p.beta2.data(), h);

  auto blocks = [&](const GemmCase& c) {
    std::vector<uint8_t> image = encode_weights(build, c.w, c.bias, c.k, c.n, c.weight_tag);
    uint64_t address = weights.take(image.size(), 64);
    memory.write(address, image.data(), image.size());
    return address;
  };
  m.q = blocks(p.q);
  m.k = blocks(p.k);
  m.v = blocks(p.v);
  m.out = blocks(p.out);
  m.up = blocks(p.up);
  m.down = blocks(p.down);
  return m;
}

struct LayerOptions {
  unsigned chunk = 0;              // rows per chunk, 0 for all L rows at once
  bool spill = false;              // STORE the first layer norm's output and LOAD it back for the feed-forward half
  uint64_t spill_mem = 0;          // L rows of H bytes
  bool attention_only = false;     // end after the output projection and store it
  bool in_place_softmax = true;
  bool in_place_layernorm = false;
  bool load_params = true;         // LOAD_PARAM of the tables and norms first
  bool shared_scores = false;      // one score buffer for every head
};

inline GemmFields layer_gemm(const GemmCase& c, uint64_t weight, uint32_t x, unsigned x_pitch, uint32_t y,
                             unsigned y_pitch, uint32_t residual, unsigned rows) {
  GemmFields f;
  f.gelu = c.gelu;
  f.residual = c.residual;
  f.weight_addr = weight;
  f.weight_tag = c.weight_tag;
  f.x_addr = x;
  f.y_addr = y;
  f.res_addr = c.residual ? residual : 0;
  f.k = c.k;
  f.n = c.n;
  f.x_pitch = x_pitch;
  f.y_pitch = y_pitch;
  f.factor = c.factor;
  f.shift = c.shift;
  f.res_shift = c.res_shift;
  f.res_scale = c.res_scale;
  f.blocks_per_stage = c.blocks_per_stage;
  f.rows = rows;
  return f;
}

// Appends one encoder layer: the K and V projections of every token, then
// for each chunk of rows the Q projection, QK, SOFTMAX and AV of every head,
// the output projection with the residual, LAYERNORM, the feed-forward pair
// and LAYERNORM, and a STORE of the chunk's output. The layer's input is
// read from x_mem and its output written to out_mem, L rows of H bytes
// each. Returns false when the tensors do not fit the build's scratchpad.
inline bool append_layer(std::vector<Instr>& program, const Build& build, const LayerParams& p,
                         const LayerMemory& m, uint64_t x_mem, uint64_t out_mem, const LayerOptions& o) {
  const unsigned seq = p.shape.seq;
  const unsigned h = p.shape.hidden;
  const unsigned f = p.shape.ffn;
  const unsigned dh = p.shape.head_size();
  const unsigned heads = p.shape.heads;
  const unsigned chunk = o.chunk && o.chunk < seq ? o.chunk : seq;
  const unsigned chunks = (seq + chunk - 1) / chunk;
  const unsigned s_pitch = row_pitch(seq);
  auto rows_field = [&](unsigned rows) { return rows == seq ? 0u : rows; };
  auto chunk_rows = [&](unsigned c) { return std::min(chunk, seq - c * chunk); };

  if (o.load_params) {
    program.push_back(instr_load_param(m.tables, kParamGelu, 512));
    if (!o.attention_only) program.push_back(instr_load_param(m.norms, kParamNorms, 4 * h));
  }

  SpadPlanner planner(build);
  uint32_t x = planner.take(SpadPlanner::tensor_bytes(chunk, h, h));
  uint32_t k = planner.take(SpadPlanner::tensor_bytes(seq, h, h), {x});
  uint32_t v = planner.take(SpadPlanner::tensor_bytes(seq, h, h), {x, k});

  uint32_t q = planner.take(SpadPlanner::tensor_bytes(chunk, h, h), {x, k});

  // keys and values of every token, after the queries when there is one chunk
  for (unsigned c = 0; c < chunks; ++c) {
    unsigned rows = chunk_rows(c);
    uint64_t offset = static_cast<uint64_t>(c) * chunk * h;
    program.push_back(instr_load(x_mem + offset, x, h, rows, h, h));
    if (chunks == 1) program.push_back(instr_gemm(layer_gemm(p.q, m.q, x, h, q, h, 0, rows_field(rows))));
    program.push_back(instr_gemm(layer_gemm(p.k, m.k, x, h, k + offset, h, 0, rows_field(rows))));
    program.push_back(instr_gemm(layer_gemm(p.v, m.v, x, h, v + offset, h, 0, rows_field(rows))));
  }

  std::vector<uint32_t> scores(heads), probs(heads);
  for (unsigned head = 0; head < heads; ++head) {
    // the scores of consecutive heads in different groups, since the softmax
    // of one head runs beside QK and AV of its neighbours
    uint32_t before = head ? scores[head - 1] : q;
    scores[head] = o.shared_scores && head ? scores[0]
                                           : planner.take(SpadPlanner::tensor_bytes(chunk, seq, s_pitch), {q, k, before});
    probs[head] = o.in_place_softmax ? scores[head]
                  : o.shared_scores && head ? probs[0]
                                            : planner.take(SpadPlanner::tensor_bytes(chunk, seq, s_pitch), {scores[head]});
  }
  uint32_t attn = planner.take(SpadPlanner::tensor_bytes(chunk, h, h), {v, probs[0]});
  uint32_t proj = planner.take(SpadPlanner::tensor_bytes(chunk, h, h), {attn, x});
  uint32_t norm1 = proj;
  if (!o.attention_only && !o.in_place_layernorm) norm1 = planner.take(SpadPlanner::tensor_bytes(chunk, h, h), {proj});

  // the feed-forward half runs from fresh space after a spill, since the
  // scoreboard holds each reuse behind the steps that read the old data
  SpadPlanner second(build);
  SpadPlanner& ffn_planner = o.spill ? second : planner;
  uint32_t ffn_in = o.spill ? ffn_planner.take(SpadPlanner::tensor_bytes(chunk, h, h)) : norm1;
  uint32_t hidden_ffn = 0, ffn_out = 0, norm2 = 0;
  if (!o.attention_only) {
    hidden_ffn = ffn_planner.take(SpadPlanner::tensor_bytes(chunk, f, f), {ffn_in});
    ffn_out = ffn_planner.take(SpadPlanner::tensor_bytes(chunk, h, h), {hidden_ffn, ffn_in});
    norm2 = o.in_place_layernorm ? ffn_out : ffn_planner.take(SpadPlanner::tensor_bytes(chunk, h, h), {ffn_out});
  }

  auto feed_forward = [&](unsigned c) {
    unsigned rows = chunk_rows(c);
    uint64_t offset = static_cast<uint64_t>(c) * chunk * h;
    program.push_back(instr_gemm(layer_gemm(p.up, m.up, ffn_in, h, hidden_ffn, f, 0, rows_field(rows))));
    program.push_back(instr_gemm(layer_gemm(p.down, m.down, hidden_ffn, f, ffn_out, h, ffn_in, rows_field(rows))));
    LayernormFields ln{ffn_out, norm2, kParamNorms + 2 * h, kParamNorms + 3 * h, h, h, p.ln2_shift, rows_field(rows)};
    program.push_back(instr_layernorm(ln));
    program.push_back(instr_store(out_mem + offset, norm2, h, rows, h, h));
  };

  for (unsigned c = 0; c < chunks; ++c) {
    unsigned rows = chunk_rows(c);
    uint64_t offset = static_cast<uint64_t>(c) * chunk * h;
    if (chunks > 1) {
      program.push_back(instr_load(x_mem + offset, x, h, rows, h, h));
      program.push_back(instr_gemm(layer_gemm(p.q, m.q, x, h, q, h, 0, rows_field(rows))));
    }
    auto scores_of = [&](unsigned head) {
      QkFields qk{q + head * dh, scores[head], k + head * dh, dh, h, s_pitch, p.qk_factor, p.qk_shift, rows_field(rows)};
      program.push_back(instr_qk(qk));
      program.push_back(instr_softmax(scores[head], probs[head], s_pitch, s_pitch, rows_field(rows)));
    };
    auto values_of = [&](unsigned head) {
      AvFields av{probs[head], attn + head * dh, v + head * dh, dh, s_pitch, h, p.av_factor, p.av_shift, rows_field(rows)};
      program.push_back(instr_av(av));
    };
    // with a score buffer per head, QK of the next head goes ahead of AV of
    // this one, so that the array has work while the softmax unit runs
    for (unsigned head = 0; head < heads; ++head) {
      if (o.shared_scores || head == 0) scores_of(head);
      if (!o.shared_scores && head + 1 < heads) scores_of(head + 1);
      values_of(head);
    }
    program.push_back(instr_gemm(layer_gemm(p.out, m.out, attn, h, proj, h, x, rows_field(rows))));
    if (o.attention_only) {
      program.push_back(instr_store(out_mem + offset, proj, h, rows, h, h));
      continue;
    }
    LayernormFields ln{proj, norm1, kParamNorms, kParamNorms + h, h, h, p.ln1_shift, rows_field(rows)};
    program.push_back(instr_layernorm(ln));
    if (o.spill) {
      program.push_back(instr_store(o.spill_mem + offset, norm1, h, rows, h, h));
    } else {
      feed_forward(c);
    }
  }

  if (o.spill && !o.attention_only) {
    for (unsigned c = 0; c < chunks; ++c) {
      unsigned rows = chunk_rows(c);
      uint64_t offset = static_cast<uint64_t>(c) * chunk * h;
      program.push_back(instr_load(o.spill_mem + offset, ffn_in, h, rows, h, h));
      feed_forward(c);
    }
  }
  return planner.ok() && second.ok();
}

// The layer computed directly from its operands, without programs or
// weight blocks, for checking the programs above.
inline std::vector<int8_t> reference_gemm(const std::vector<int8_t>& x, unsigned rows, const GemmCase& c,
                                          const std::vector<int8_t>& residual, const std::vector<uint8_t>& gelu) {
  RequantParams params;
  params.factor = c.factor;
  params.shift = c.shift;
  params.gelu = c.gelu;
  params.residual = c.residual;
  params.res_scale = c.res_scale;
  params.res_shift = c.res_shift;
  std::vector<int8_t> y(static_cast<size_t>(rows) * c.n);
  std::vector<int32_t> acc(c.n);
  for (unsigned i = 0; i < rows; ++i) {
    std::fill(acc.begin(), acc.end(), 0);
    for (unsigned kk = 0; kk < c.k; ++kk) {
      int32_t a = x[static_cast<size_t>(i) * c.k + kk];
      if (!a) continue;
      const int8_t* w = &c.w[static_cast<size_t>(kk) * c.n];
      for (unsigned n = 0; n < c.n; ++n) acc[n] += a * w[n];
    }
    for (unsigned n = 0; n < c.n; ++n) {
      int8_t r = c.residual ? residual[static_cast<size_t>(i) * c.n + n] : 0;
      y[static_cast<size_t>(i) * c.n + n] = requantize(acc[n], c.bias[n], r, params, gelu.data()).value;
    }
  }
  return y;
}

inline std::vector<int8_t> reference_layer(const LayerParams& p, const std::vector<int8_t>& x,
                                           const std::vector<bool>& valid, bool attention_only) {
  const unsigned seq = p.shape.seq, h = p.shape.hidden, dh = p.shape.head_size();
  std::vector<uint8_t> gelu = gelu_table();
  std::vector<uint8_t> exp = exp_table();
  std::vector<int8_t> none;
  std::vector<int8_t> q = reference_gemm(x, seq, p.q, none, gelu);
  std::vector<int8_t> k = reference_gemm(x, seq, p.k, none, gelu);
  std::vector<int8_t> v = reference_gemm(x, seq, p.v, none, gelu);

  RequantParams qk_params, av_params;
  qk_params.factor = p.qk_factor;
  qk_params.shift = p.qk_shift;
  av_params.factor = p.av_factor;
  av_params.shift = p.av_shift;
  std::vector<int8_t> attn(static_cast<size_t>(seq) * h);
  for (unsigned head = 0; head < p.shape.heads; ++head) {
    for (unsigned i = 0; i < seq; ++i) {
      std::vector<int8_t> scores(seq);
      for (unsigned j = 0; j < seq; ++j) {
        int32_t acc = 0;
        for (unsigned d = 0; d < dh; ++d) acc += q[i * h + head * dh + d] * k[j * h + head * dh + d];
        scores[j] = requantize(acc, 0, 0, qk_params, nullptr).value;
      }
      std::vector<uint8_t> probs = softmax_row(scores, valid, exp.data());
      for (unsigned d = 0; d < dh; ++d) {
        int32_t acc = 0;
        for (unsigned j = 0; j < seq; ++j) acc += static_cast<int32_t>(probs[j]) * v[j * h + head * dh + d];
        attn[i * h + head * dh + d] = requantize(acc, 0, 0, av_params, nullptr).value;
      }
    }
  }
  std::vector<int8_t> proj = reference_gemm(attn, seq, p.out, x, gelu);
  if (attention_only) return proj;

  auto norm = [&](const std::vector<int8_t>& in, const std::vector<int8_t>& gamma, const std::vector<int8_t>& beta,
                  unsigned shift) {
    std::vector<int8_t> out(in.size());
    for (unsigned i = 0; i < seq; ++i) {
      std::vector<int8_t> row(in.begin() + i * h, in.begin() + (i + 1) * h);
      std::vector<int8_t> y = layernorm_row(row, gamma, beta, shift);
      std::copy(y.begin(), y.end(), out.begin() + i * h);
    }
    return out;
  };
  std::vector<int8_t> norm1 = norm(proj, p.gamma1, p.beta1, p.ln1_shift);
  std::vector<int8_t> hidden_ffn = reference_gemm(norm1, seq, p.up, none, gelu);
  std::vector<int8_t> ffn_out = reference_gemm(hidden_ffn, seq, p.down, norm1, gelu);
  return norm(ffn_out, p.gamma2, p.beta2, p.ln2_shift);
}

// valid tokens of a random mask: a padded tail, scattered gaps or none
inline std::vector<bool> random_valid(Random& random, unsigned seq) {
  std::vector<bool> valid(seq, true);
  unsigned style = random.below(3);
  if (style == 0) {
    unsigned keep = 1 + random.below(seq);
    for (unsigned t = keep; t < seq; ++t) valid[t] = false;
  } else if (style == 1) {
    unsigned density = 20 + random.below(80);
    bool any = false;
    for (unsigned t = 0; t < seq; ++t) {
      valid[t] = random.chance(density);
      any = any || valid[t];
    }
    if (!any) valid[random.below(seq)] = true;
  }
  return valid;
}

// The 64-byte mask; bits at and past L are set at random, since they are padding anyway.
template <class Mem>
void write_mask(Mem& memory, uint64_t address, const std::vector<bool>& valid, Random& random) {
  for (unsigned byte = 0; byte < 64; ++byte) {
    uint8_t value = 0;
    for (unsigned bit = 0; bit < 8; ++bit) {
      unsigned t = 8 * byte + bit;
      bool set = t < valid.size() ? valid[t] : random.chance(50);
      if (set) value |= 1 << bit;
    }
    memory.write8(address + byte, value);
  }
}

}  // namespace smn

#endif
