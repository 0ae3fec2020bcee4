#ifndef SMN_SPILL_H
#define SMN_SPILL_H

#include <algorithm>
#include <cstdint>
#include <numeric>
#include <vector>

#include "smn_layer.h"

namespace smn {

// memory the chunked program spills into, L rows of H bytes each
struct SpillMemory {
  uint64_t q = 0, k = 0, v = 0, attn = 0, norm = 0;
};

template <class Alloc>
SpillMemory take_spill_memory(Alloc& allocator, const LayerShape& shape) {
  uint64_t bytes = static_cast<uint64_t>(shape.seq) * shape.hidden;
  SpillMemory m;
  m.q = allocator.take(bytes);
  m.k = allocator.take(bytes);
  m.v = allocator.take(bytes);
  m.attn = allocator.take(bytes);
  m.norm = allocator.take(bytes);
  return m;
}

enum class KvMode { automatic, resident, sliced };

struct SpillOptions {
  unsigned chunk = 64;
  KvMode kv = KvMode::automatic;
  bool in_place_softmax = true;
  bool in_place_layernorm = false;
};

struct SpillPlan {
  bool fits = false;
  bool sliced = false;
  unsigned chunk = 0;
  unsigned chunks = 0;
  unsigned group_heads = 1;
};

// Heads are loaded in groups whose columns start and end on 32-byte
// boundaries, because LOAD and STORE move whole 32-byte units. A group of
// one head is the usual case (head size a multiple of 32).
inline unsigned heads_per_slice(unsigned head_size) { return 32 / std::gcd(head_size, 32u); }

// K and V of every token stay in the scratchpad where they fit. Otherwise
// they go to memory and come back a head group at a time by 2-D LOADs into
// compact buffers. Since QK takes one pitch for Q and K and AV one for V
// and O, the queries and the attention output take the same way.
class SpillBuilder {
 public:
  SpillBuilder(const Build& build, const LayerParams& params, const LayerMemory& weights, const SpillMemory& spill,
               const SpillOptions& options)
      : build_(build), p_(params), m_(weights), spill_(spill), o_(options) {}

  SpillPlan append(std::vector<Instr>& program, uint64_t x_mem, uint64_t out_mem) {
    SpillPlan plan;
    std::vector<KvMode> modes;
    if (o_.kv != KvMode::sliced) modes.push_back(KvMode::resident);
    if (o_.kv != KvMode::resident) modes.push_back(KvMode::sliced);
    for (KvMode mode : modes) {
      std::vector<Instr> steps;
      ok_ = true;
      sliced_ = mode == KvMode::sliced;
      attention_ = SpadPlanner(build_);
      proj_ = norm_ = 0;
      emit(steps, x_mem, out_mem);
      if (!ok_) continue;
      program.insert(program.end(), steps.begin(), steps.end());
      plan.fits = true;
      plan.sliced = sliced_;
      break;
    }
    plan.chunk = chunk();
    plan.chunks = chunks();
    plan.group_heads = heads_per_slice(p_.shape.head_size());
    return plan;
  }

 private:
  unsigned seq() const { return p_.shape.seq; }
  unsigned chunk() const { return o_.chunk && o_.chunk < seq() ? o_.chunk : seq(); }
  unsigned chunks() const { return (seq() + chunk() - 1) / chunk(); }
  unsigned chunk_rows(unsigned c) const { return std::min(chunk(), seq() - c * chunk()); }
  unsigned rows_field(unsigned rows) const { return rows == seq() ? 0u : rows; }
  uint64_t row_offset(unsigned c) const { return static_cast<uint64_t>(c) * chunk() * p_.shape.hidden; }

  uint32_t take(SpadPlanner& planner, unsigned rows, unsigned row_bytes, unsigned pitch,
                std::initializer_list<uint32_t> apart = {}) {
    uint32_t address = planner.take(SpadPlanner::tensor_bytes(rows, row_bytes, pitch), apart);
    ok_ = ok_ && planner.ok();
    return address;
  }

  void emit(std::vector<Instr>& program, uint64_t x_mem, uint64_t out_mem) {
    const unsigned h = p_.shape.hidden;
    const unsigned r = chunk();
    program.push_back(instr_load_param(m_.tables, kParamGelu, 512));
    program.push_back(instr_load_param(m_.norms, kParamNorms, 4 * h));

    // keys and values
    SpadPlanner first(build_);
    uint32_t x = 0, k_whole = 0, v_whole = 0;
    uint32_t k_chunk[2] = {0, 0}, v_chunk[2] = {0, 0};
    if (sliced_) {
      x = take(first, r, h, h);
      for (unsigned b = 0; b < 2; ++b) {
        k_chunk[b] = take(first, r, h, h, {x});
        v_chunk[b] = take(first, r, h, h, {x, k_chunk[b]});
      }
    } else {
      // whole K and V stay through the attention half, which plans in the same space
      k_whole = take(attention_, seq(), h, h);
      v_whole = take(attention_, seq(), h, h, {k_whole});
      x = take(attention_, r, h, h, {k_whole, v_whole});
    }
    for (unsigned c = 0; c < chunks(); ++c) {
      unsigned rows = chunk_rows(c);
      uint64_t offset = row_offset(c);
      program.push_back(instr_load(x_mem + offset, x, h, rows, h, h));
      if (sliced_) {
        uint32_t k = k_chunk[c % 2], v = v_chunk[c % 2];
        program.push_back(instr_gemm(layer_gemm(p_.k, m_.k, x, h, k, h, 0, rows_field(rows))));
        program.push_back(instr_store(spill_.k + offset, k, h, rows, h, h));
        program.push_back(instr_gemm(layer_gemm(p_.v, m_.v, x, h, v, h, 0, rows_field(rows))));
        program.push_back(instr_store(spill_.v + offset, v, h, rows, h, h));
      } else {
        program.push_back(instr_gemm(layer_gemm(p_.k, m_.k, x, h, k_whole + offset, h, 0, rows_field(rows))));
        program.push_back(instr_gemm(layer_gemm(p_.v, m_.v, x, h, v_whole + offset, h, 0, rows_field(rows))));
      }
    }

    if (sliced_) {
      attention_sliced(program, x_mem);
    } else {
      attention_resident(program, x_mem, x, k_whole, v_whole);
    }
    if (!ok_) return;
    feed_forward(program, out_mem);
  }

  // output projection and first norm, spilled
  void finish_attention(std::vector<Instr>& program, unsigned c, uint32_t x, uint32_t attn, SpadPlanner& planner) {
    const unsigned h = p_.shape.hidden;
    unsigned rows = chunk_rows(c);
    if (!proj_) {
      proj_ = take(planner, chunk(), h, h, {attn, x});
      norm_ = take(planner, chunk(), h, h, {proj_});
    }
    program.push_back(instr_gemm(layer_gemm(p_.out, m_.out, attn, h, proj_, h, x, rows_field(rows))));
    LayernormFields ln{proj_, norm_, kParamNorms, kParamNorms + h, h, h, p_.ln1_shift, rows_field(rows)};
    program.push_back(instr_layernorm(ln));
    program.push_back(instr_store(spill_.norm + row_offset(c), norm_, h, rows, h, h));
  }

  void attention_resident(std::vector<Instr>& program, uint64_t x_mem, uint32_t x, uint32_t k, uint32_t v) {
    const unsigned h = p_.shape.hidden, dh = p_.shape.head_size(), r = chunk();
    const unsigned s_pitch = row_pitch(seq());
    uint32_t q = take(attention_, r, h, h, {x, k});
    uint32_t scores = take(attention_, r, seq(), s_pitch, {q, k});
    uint32_t probs = o_.in_place_softmax ? scores : take(attention_, r, seq(), s_pitch, {scores});
    uint32_t attn = take(attention_, r, h, h, {v, probs});
    if (!ok_) return;
    for (unsigned c = 0; c < chunks(); ++c) {
      unsigned rows = chunk_rows(c);
      program.push_back(instr_load(x_mem + row_offset(c), x, h, rows, h, h));
      program.push_back(instr_gemm(layer_gemm(p_.q, m_.q, x, h, q, h, 0, rows_field(rows))));
      for (unsigned head = 0; head < p_.shape.heads; ++head) {
        QkFields qk{q + head * dh, scores, k + head * dh, dh, h, s_pitch, p_.qk_factor, p_.qk_shift, rows_field(rows)};
        program.push_back(instr_qk(qk));
        program.push_back(instr_softmax(scores, probs, s_pitch, s_pitch, rows_field(rows)));
        AvFields av{probs, attn + head * dh, v + head * dh, dh, s_pitch, h, p_.av_factor, p_.av_shift, rows_field(rows)};
        program.push_back(instr_av(av));
      }
      finish_attention(program, c, x, attn, attention_);
    }
  }

  void attention_sliced(std::vector<Instr>& program, uint64_t x_mem) {
    const unsigned h = p_.shape.hidden, dh = p_.shape.head_size(), r = chunk();
    const unsigned group = heads_per_slice(dh);
    const unsigned slice = group * dh;
    const unsigned s_pitch = row_pitch(seq());
    SpadPlanner& planner = attention_;
    uint32_t x = take(planner, r, h, h);
    uint32_t q = take(planner, r, h, h, {x});
    uint32_t attn = take(planner, r, h, h, {q});

    // two sets of head buffers, used in turn
    struct HeadBuffers {
      uint32_t k = 0, v = 0, q = 0, scores = 0, probs = 0, out = 0;
    } set[2];
    for (auto& b : set) {
      b.k = take(planner, seq(), slice, slice, {x});
      b.q = take(planner, r, slice, slice, {b.k});
      b.v = take(planner, seq(), slice, slice, {b.k});
      b.scores = take(planner, r, seq(), s_pitch, {b.q, b.k});
      b.probs = o_.in_place_softmax ? b.scores : take(planner, r, seq(), s_pitch, {b.scores});
      b.out = take(planner, r, slice, slice, {b.v, b.probs});
    }
    if (!ok_) return;

    for (unsigned c = 0; c < chunks(); ++c) {
      unsigned rows = chunk_rows(c);
      uint64_t offset = row_offset(c);
      program.push_back(instr_load(x_mem + offset, x, h, rows, h, h));
      program.push_back(instr_gemm(layer_gemm(p_.q, m_.q, x, h, q, h, 0, rows_field(rows))));
      program.push_back(instr_store(spill_.q + offset, q, h, rows, h, h));
      for (unsigned first = 0; first < p_.shape.heads; first += group) {
        const HeadBuffers& b = set[(first / group) % 2];
        uint32_t column = first * dh;
        program.push_back(instr_load(spill_.k + column, b.k, slice, seq(), h, slice));
        program.push_back(instr_load(spill_.v + column, b.v, slice, seq(), h, slice));
        program.push_back(instr_load(spill_.q + offset + column, b.q, slice, rows, h, slice));
        for (unsigned head = first; head < first + group; ++head) {
          uint32_t within = (head - first) * dh;
          QkFields qk{b.q + within, b.scores, b.k + within, dh, slice, s_pitch, p_.qk_factor, p_.qk_shift, rows_field(rows)};
          program.push_back(instr_qk(qk));
          program.push_back(instr_softmax(b.scores, b.probs, s_pitch, s_pitch, rows_field(rows)));
          AvFields av{b.probs, b.out + within, b.v + within, dh, s_pitch, slice, p_.av_factor, p_.av_shift, rows_field(rows)};
          program.push_back(instr_av(av));
        }
        program.push_back(instr_store(spill_.attn + offset + column, b.out, slice, rows, h, slice));
      }
      program.push_back(instr_load(spill_.attn + offset, attn, h, rows, h, h));
      finish_attention(program, c, x, attn, planner);
    }
  }

  // the feed-forward half from fresh space, reading back the spilled norms
  void feed_forward(std::vector<Instr>& program, uint64_t out_mem) {
    const unsigned h = p_.shape.hidden, f = p_.shape.ffn, r = chunk();
    SpadPlanner planner(build_);
    uint32_t in = take(planner, r, h, h);
    uint32_t hidden = take(planner, r, f, f, {in});
    uint32_t out = take(planner, r, h, h, {hidden, in});
    uint32_t norm = o_.in_place_layernorm ? out : take(planner, r, h, h, {out});
    if (!ok_) return;
    for (unsigned c = 0; c < chunks(); ++c) {
      unsigned rows = chunk_rows(c);
      uint64_t offset = row_offset(c);
      program.push_back(instr_load(spill_.norm + offset, in, h, rows, h, h));
      program.push_back(instr_gemm(layer_gemm(p_.up, m_.up, in, h, hidden, f, 0, rows_field(rows))));
      program.push_back(instr_gemm(layer_gemm(p_.down, m_.down, hidden, f, out, h, in, rows_field(rows))));
      LayernormFields ln{out, norm, kParamNorms + 2 * h, kParamNorms + 3 * h, h, h, p_.ln2_shift, rows_field(rows)};
      program.push_back(instr_layernorm(ln));
      program.push_back(instr_store(out_mem + offset, norm, h, rows, h, h));
    }
  }

  Build build_;
  const LayerParams& p_;
  LayerMemory m_;
  SpillMemory spill_;
  SpillOptions o_;
  bool ok_ = true;
  bool sliced_ = false;
  SpadPlanner attention_{build_};
  uint32_t proj_ = 0, norm_ = 0;
};

// Scratchpad bytes the layer's tensors take when the program runs all L
// rows at once and keeps every intermediate: input, Q, K, V, one head's
// scores, attention output, projection, first norm, feed-forward hidden
// and output, and the layer output.
inline uint64_t unchunked_bytes(const LayerShape& shape) {
  uint64_t rows = shape.seq;
  return rows * (9ull * shape.hidden + shape.ffn) + rows * row_pitch(shape.seq);
}

}  // namespace smn

#endif
