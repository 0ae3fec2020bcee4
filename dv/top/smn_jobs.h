#ifndef SMN_JOBS_H
#define SMN_JOBS_H

#include <cmath>
#include <cstdint>
#include <vector>

#include "smn_image.h"
#include "smn_memory.h"
#include "smn_tb.h"

namespace smn {

// memory map of the test images
constexpr uint64_t kRingBase = 0x0100000000ull;
constexpr uint64_t kProgBase = 0x0100100000ull;
constexpr uint64_t kWeightBase = 0x0200000000ull;
constexpr uint64_t kInputBase = 0x0300000000ull;
constexpr uint64_t kOutputBase = 0x0400000000ull;

class Allocator {
 public:
  explicit Allocator(uint64_t base) : next_(base) {}
  uint64_t take(uint64_t bytes, uint64_t align = 64) {
    next_ = (next_ + align - 1) / align * align;
    uint64_t address = next_;
    next_ += bytes;
    return address;
  }

 private:
  uint64_t next_;
};

struct GemmCase {
  unsigned seq = 8;
  unsigned k = 32;
  unsigned n = 32;
  bool gelu = false;
  bool residual = false;
  std::vector<int8_t> x;
  std::vector<int8_t> w;
  std::vector<int32_t> bias;
  std::vector<int8_t> res;
  int32_t factor = 1;
  unsigned shift = 0;
  unsigned res_shift = 0;
  uint8_t res_scale = 0;
  unsigned blocks_per_stage = 1;
  uint16_t weight_tag = 0;
};

inline int8_t random_int8(Random& random) { return static_cast<int8_t>(random.below(256)); }

// Random operands with the scale set so that a few outputs clip at each end.
// Columns 0 and 1 carry biases next to the 32-bit limits, so the bias add
// saturates there too.
inline GemmCase random_gemm(Random& random, unsigned seq, unsigned k, unsigned n, bool gelu,
                            bool residual) {
  GemmCase c;
  c.seq = seq;
  c.k = k;
  c.n = n;
  c.gelu = gelu;
  c.residual = residual;
  c.x.resize(static_cast<size_t>(seq) * k);
  c.w.resize(static_cast<size_t>(k) * n);
  c.bias.resize(n);
  c.res.resize(static_cast<size_t>(seq) * n);
  for (auto& value : c.x) value = random_int8(random);
  for (auto& value : c.w) value = static_cast<int8_t>(static_cast<int>(random.below(16)) - 8);
  double sigma = std::sqrt(static_cast<double>(k)) * 74.0 * 4.6;
  for (auto& value : c.bias) {
    value = static_cast<int32_t>(random.below(static_cast<uint32_t>(2 * sigma) + 1)) - static_cast<int32_t>(sigma);
  }
  if (n >= 2) {
    c.bias[0] = INT32_MAX - static_cast<int32_t>(random.below(1000));
    c.bias[1] = INT32_MIN + static_cast<int32_t>(random.below(1000));
  }
  for (auto& value : c.res) value = random_int8(random);
  c.shift = 16 + random.below(8);
  double target = 55.0 + random.below(40);
  c.factor = static_cast<int32_t>(std::ldexp(target / sigma, static_cast<int>(c.shift)));
  if (random.chance(30)) c.factor = -c.factor;
  c.res_scale = static_cast<uint8_t>(random.below(256));
  c.res_shift = random.below(9);
  c.weight_tag = static_cast<uint16_t>(random.below(65536));
  return c;
}

struct PlacedGemm {
  GemmCase gemm;
  uint64_t weight_addr = 0;
  uint64_t weight_bytes = 0;
  uint64_t y_mem = 0;
  unsigned y_pitch_mem = 0;
  GemmFields fields;
};

struct SpadPlace {
  uint32_t x = 0;
  uint32_t residual = 0;
  uint32_t y = 0;
};

inline unsigned row_pitch(unsigned bytes) { return (bytes + 31) / 32 * 32; }

// X, the residual and Y back to back from spad_base
inline SpadPlace packed_place(const GemmCase& c, uint32_t spad_base) {
  SpadPlace place;
  place.x = spad_base;
  place.residual = (place.x + c.seq * row_pitch(c.k) + 63) / 64 * 64;
  place.y = (place.residual + (c.residual ? c.seq * row_pitch(c.n) : 0) + 63) / 64 * 64;
  return place;
}

// Writes the GEMM's operands into memory and appends LOAD, GEMM and STORE
// steps to the program, with the scratchpad addresses of place.
template <class Mem>
PlacedGemm place_gemm_at(const Build& build, Mem& memory, Allocator& inputs, Allocator& weights,
                         Allocator& outputs, const GemmCase& c, const SpadPlace& place,
                         std::vector<Instr>& program, bool store = true) {
  PlacedGemm placed;
  placed.gemm = c;
  unsigned x_pitch = row_pitch(c.k);
  unsigned y_pitch = row_pitch(c.n);
  uint32_t x_spad = place.x;
  uint32_t r_spad = place.residual;
  uint32_t y_spad = place.y;

  uint64_t x_mem = inputs.take(static_cast<uint64_t>(c.seq) * x_pitch);
  for (unsigned i = 0; i < c.seq; ++i) memory.write(x_mem + i * x_pitch, &c.x[static_cast<size_t>(i) * c.k], c.k);
  program.push_back(instr_load(x_mem, x_spad, x_pitch, c.seq, x_pitch, x_pitch));

  if (c.residual) {
    uint64_t r_mem = inputs.take(static_cast<uint64_t>(c.seq) * y_pitch);
    for (unsigned i = 0; i < c.seq; ++i) memory.write(r_mem + i * y_pitch, &c.res[static_cast<size_t>(i) * c.n], c.n);
    program.push_back(instr_load(r_mem, r_spad, y_pitch, c.seq, y_pitch, y_pitch));
  }

  std::vector<uint8_t> blocks = encode_weights(build, c.w, c.bias, c.k, c.n, c.weight_tag);
  placed.weight_addr = weights.take(blocks.size(), 64);
  placed.weight_bytes = blocks.size();
  memory.write(placed.weight_addr, blocks.data(), blocks.size());

  GemmFields f;
  f.gelu = c.gelu;
  f.residual = c.residual;
  f.weight_addr = placed.weight_addr;
  f.weight_tag = c.weight_tag;
  f.x_addr = x_spad;
  f.y_addr = y_spad;
  f.res_addr = c.residual ? r_spad : 0;
  f.k = c.k;
  f.n = c.n;
  f.x_pitch = x_pitch;
  f.y_pitch = y_pitch;
  f.factor = c.factor;
  f.shift = c.shift;
  f.res_shift = c.res_shift;
  f.res_scale = c.res_scale;
  f.blocks_per_stage = c.blocks_per_stage;
  placed.fields = f;
  program.push_back(instr_gemm(f));

  if (store) {
    placed.y_mem = outputs.take(static_cast<uint64_t>(c.seq) * y_pitch);
    placed.y_pitch_mem = y_pitch;
    program.push_back(instr_store(placed.y_mem, y_spad, y_pitch, c.seq, y_pitch, y_pitch));
  }
  return placed;
}

template <class Mem>
PlacedGemm place_gemm(const Build& build, Mem& memory, Allocator& inputs, Allocator& weights,
                      Allocator& outputs, const GemmCase& c, uint32_t spad_base,
                      std::vector<Instr>& program, bool store = true) {
  return place_gemm_at(build, memory, inputs, weights, outputs, c, packed_place(c, spad_base), program, store);
}

// a GELU-like int8 table: entry i maps the byte value i read as int8
inline std::vector<uint8_t> gelu_table() {
  std::vector<uint8_t> table(256);
  for (int i = 0; i < 256; ++i) {
    double x = static_cast<int8_t>(i) / 16.0;
    double y = 0.5 * x * (1.0 + std::erf(x / std::sqrt(2.0)));
    table[i] = static_cast<uint8_t>(static_cast<int8_t>(std::lround(std::fmin(127.0, y * 16.0))));
  }
  return table;
}

// exponential table for scores with four fraction bits
inline std::vector<uint8_t> exp_table() {
  std::vector<uint8_t> table(256);
  for (int d = 0; d < 256; ++d) table[d] = static_cast<uint8_t>(std::lround(255.0 * std::exp(-d / 16.0)));
  return table;
}

template <class Mem>
void write_program(Mem& memory, uint64_t address, const std::vector<Instr>& program) {
  for (size_t i = 0; i < program.size(); ++i) {
    for (unsigned w = 0; w < 16; ++w) memory.write32(address + i * kInstrBytes + 4 * w, program[i].word[w]);
  }
}

template <class Mem>
void write_descriptor(Mem& memory, uint64_t slot_address, const Descriptor& desc) {
  auto words = desc.words();
  for (unsigned i = 0; i < 8; ++i) memory.write32(slot_address + 4 * i, words[i]);
}

template <class Mem>
void write_mask_all(Mem& memory, uint64_t address, unsigned seq) {
  for (unsigned t = 0; t < 512; ++t) {
    uint8_t byte = memory.read8(address + t / 8);
    if (t < seq) byte |= 1 << (t % 8);
    memory.write8(address + t / 8, byte);
  }
}

}  // namespace smn

#endif
