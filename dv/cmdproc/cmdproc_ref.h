#ifndef CMDPROC_REF_H
#define CMDPROC_REF_H

#include <algorithm>
#include <cstdint>
#include <vector>

#ifndef SMN_NUM_PE
#define SMN_NUM_PE 32
#endif
#ifndef SMN_PE_MULTS
#define SMN_PE_MULTS 32
#endif
#ifndef SMN_SPAD_DEPTH
#define SMN_SPAD_DEPTH 2048
#endif
#ifndef SMN_HAS_SOFTMAX
#define SMN_HAS_SOFTMAX 0
#endif
#ifndef SMN_HAS_LAYERNORM
#define SMN_HAS_LAYERNORM 0
#endif

namespace ref {

constexpr uint32_t kNumPe = SMN_NUM_PE;
constexpr uint32_t kPeMults = SMN_PE_MULTS;
constexpr uint32_t kSpadDepth = SMN_SPAD_DEPTH;
constexpr bool kHasSoftmax = SMN_HAS_SOFTMAX != 0;
constexpr bool kHasLayernorm = SMN_HAS_LAYERNORM != 0;
constexpr uint32_t kHalf = kPeMults / 2;
constexpr uint32_t kPsumRows = 64;
constexpr uint32_t kMinRows = 8;
constexpr uint32_t kTileBytes = kNumPe * kPeMults / 2;
constexpr uint32_t kHalfBytes = 64 * kSpadDepth;
constexpr uint32_t kHalfBase[2] = {0x00000, 0x20000};
constexpr uint32_t kActLo = 0x40000;
constexpr uint32_t kActHi = 0x100000;
constexpr uint32_t kParamBase = 0x100000;
constexpr uint32_t kParamBytes = 16384;
constexpr uint32_t kExpTable = 0x100;
constexpr uint64_t kMemTop = 1ull << 40;

// opcodes and event codes from the interface specification
enum Opcode : uint8_t {
  kOpLoad = 0x01,
  kOpStore = 0x02,
  kOpLoadParam = 0x03,
  kOpGemm = 0x10,
  kOpQk = 0x11,
  kOpAv = 0x12,
  kOpSoftmax = 0x20,
  kOpLayernorm = 0x21,
  kOpBoundary = 0x30,
  kOpEnd = 0x3f,
};

enum Event : uint8_t {
  kEvNone = 0x00,
  kEvBadInstr = 0x31,
  kEvNoFit = 0x32,
  kEvNotBuilt = 0x34,
};

struct Instr {
  uint32_t w[16] = {};
};

// instruction builders
inline Instr load_like(uint8_t op, uint64_t mem, uint32_t spad, uint32_t row_bytes, uint32_t rows,
                       uint32_t mem_stride, uint32_t spad_stride) {
  Instr in;
  in.w[0] = op;
  in.w[1] = static_cast<uint32_t>(mem);
  in.w[2] = static_cast<uint32_t>(mem >> 32) & 0xff;
  in.w[3] = spad;
  in.w[4] = (row_bytes & 0xffff) | (rows << 16);
  in.w[5] = mem_stride;
  in.w[6] = spad_stride;
  return in;
}

inline Instr make_load(uint64_t mem, uint32_t spad, uint32_t row_bytes, uint32_t rows,
                       uint32_t mem_stride, uint32_t spad_stride) {
  return load_like(kOpLoad, mem, spad, row_bytes, rows, mem_stride, spad_stride);
}

inline Instr make_store(uint64_t mem, uint32_t spad, uint32_t row_bytes, uint32_t rows,
                        uint32_t mem_stride, uint32_t spad_stride) {
  return load_like(kOpStore, mem, spad, row_bytes, rows, mem_stride, spad_stride);
}

inline Instr make_param(uint64_t mem, uint32_t offset, uint32_t bytes) {
  return load_like(kOpLoadParam, mem, offset, bytes, 1, 0, 0);
}

struct GemmArgs {
  uint64_t weights = 0;
  uint32_t tag = 0;
  uint32_t x = 0, y = 0, r = 0;
  uint32_t k = 32, n = 32;
  uint32_t x_pitch = 32, y_pitch = 32;
  uint32_t factor = 0;
  uint32_t shift = 0, rshift = 0, rscale = 0;
  uint32_t sub_blocks = 1;
  uint32_t rows = 0;
  bool gelu = false, residual = false;
};

// the sizes of a job that its steps are checked against
struct Shape {
  uint32_t seq = 64;
  uint32_t hidden = 256;
  uint32_t heads = 4;
  uint32_t head() const { return hidden / heads; }
};

inline Instr make_gemm(const GemmArgs& g) {
  Instr in;
  in.w[0] = kOpGemm | ((g.gelu ? 1u : 0u) << 8) | ((g.residual ? 1u : 0u) << 9);
  in.w[1] = static_cast<uint32_t>(g.weights);
  in.w[2] = (static_cast<uint32_t>(g.weights >> 32) & 0xff) | (g.tag << 16);
  in.w[3] = g.x;
  in.w[4] = g.y;
  in.w[5] = g.r;
  in.w[6] = (g.k & 0xffff) | (g.n << 16);
  in.w[7] = (g.x_pitch & 0xffff) | (g.y_pitch << 16);
  in.w[8] = g.factor;
  in.w[9] = (g.shift & 0x3f) | ((g.rshift & 0x3f) << 8) | ((g.rscale & 0xff) << 16);
  in.w[10] = g.sub_blocks;
  in.w[11] = g.rows;
  return in;
}

// QK: a = Q, b = K, c = S; AV: a = P, b = V, c = O
struct AttnArgs {
  uint32_t a = 0, b = 0, c = 0;
  uint32_t head = 64;
  uint32_t pitch_lo = 256, pitch_hi = 64;
  uint32_t factor = 1, shift = 0, rows = 0;
};

inline Instr make_attention(uint8_t op, const AttnArgs& t) {
  Instr in;
  in.w[0] = op;
  in.w[3] = t.a;
  in.w[4] = t.c;
  in.w[5] = t.b;
  in.w[6] = t.head;
  in.w[7] = (t.pitch_lo & 0xffff) | (t.pitch_hi << 16);
  in.w[8] = t.factor;
  in.w[9] = t.shift;
  in.w[11] = t.rows;
  return in;
}

struct RowArgs {
  uint32_t src = 0, dst = 0, src_pitch = 64, dst_pitch = 64;
  uint32_t gamma = 0, beta = 0, shift = 0, rows = 0;
};

inline Instr make_softmax(const RowArgs& r) {
  Instr in;
  in.w[0] = kOpSoftmax;
  in.w[3] = r.src;
  in.w[4] = r.dst;
  in.w[7] = (r.src_pitch & 0xffff) | (r.dst_pitch << 16);
  in.w[11] = r.rows;
  return in;
}

inline Instr make_layernorm(const RowArgs& r) {
  Instr in;
  in.w[0] = kOpLayernorm;
  in.w[3] = r.src;
  in.w[4] = r.dst;
  in.w[5] = r.gamma;
  in.w[6] = r.beta;
  in.w[7] = (r.src_pitch & 0xffff) | (r.dst_pitch << 16);
  in.w[9] = r.shift;
  in.w[11] = r.rows;
  return in;
}

inline Instr make_plain(uint8_t op) {
  Instr in;
  in.w[0] = op;
  return in;
}

// byte ranges, half-open
struct Range {
  bool en = false;
  uint64_t lo = 0, hi = 0;
};

inline bool overlaps(const Range& a, const Range& b) {
  return a.en && b.en && a.lo < b.hi && b.lo < a.hi;
}

struct Xfer {
  uint64_t mem = 0;
  uint32_t spad = 0, row_bytes = 0, rows = 0, mem_stride = 0, spad_stride = 0;
};

enum class Kind { kLoad, kStore, kParam, kGemm, kBoundary, kEnd, kQk, kAv, kSoftmax, kLayernorm };

struct Step {
  int index = 0;
  uint8_t code = kEvNone;
  Kind kind = Kind::kBoundary;
  Range rd0, rd1, rd2, wr, mem;
  bool mem_write = false;
  Xfer xfer;
  GemmArgs gemm;
  AttnArgs attn;
  RowArgs row;
  uint32_t rows = 0;  // rows R of a compute step
  uint32_t blocks = 0, k_chunks = 0, payload = 0;
};

// a small build keeps each range inside the rows of one group
inline bool fits_build(uint64_t lo, uint64_t hi) {
  if (kSpadDepth >= 2048) return true;
  uint64_t last = hi - 1;
  uint64_t row_first = (lo >> 6) & 0x7ff, row_last = (last >> 6) & 0x7ff;
  return row_first < kSpadDepth && row_last < kSpadDepth && (lo >> 17) == (last >> 17);
}

inline bool in_act(uint64_t lo, uint64_t hi) { return lo >= kActLo && hi <= kActHi; }

inline bool in_act(const Range& r) { return in_act(r.lo, r.hi); }
inline bool fits_build(const Range& r) { return fits_build(r.lo, r.hi); }

// rows rows of row_bytes bytes from address, pitch apart
inline Range span(uint64_t address, uint32_t rows, uint64_t pitch, uint64_t row_bytes) {
  return {true, address, address + static_cast<uint64_t>(rows - 1) * pitch + row_bytes};
}

inline uint32_t ceil_div(uint32_t a, uint32_t b) { return (a + b - 1) / b; }

inline Step decode(const Instr& in, int index, const Shape& shape) {
  Step s;
  s.index = index;
  const uint32_t seq_len = shape.seq;
  const uint32_t* w = in.w;
  uint32_t op = w[0] & 0xff, flags = (w[0] >> 8) & 0xff, upper = w[0] >> 16;
  auto zero_from = [&](int first) {
    for (int i = first; i < 16; ++i)
      if (w[i]) return false;
    return true;
  };
  bool bad = false, nofit = false, unbuilt = false;
  // row count of the compute steps
  uint32_t rows_field = w[11] & 0x3ff;
  bool rows_bad = (w[11] >> 10) || rows_field > seq_len;
  uint32_t rows = rows_field ? rows_field : seq_len;
  s.rows = rows;

  if (op == kOpLoad || op == kOpStore || op == kOpLoadParam) {
    bool param = op == kOpLoadParam;
    s.kind = param ? Kind::kParam : (op == kOpLoad ? Kind::kLoad : Kind::kStore);
    uint64_t mem = w[1] | (static_cast<uint64_t>(w[2] & 0xff) << 32);
    uint32_t row_bytes = w[4] & 0xffff, rows = w[4] >> 16;
    bad |= flags || upper || (w[2] >> 8) || !zero_from(7);
    bad |= (mem % 32) || (row_bytes % 32) || row_bytes == 0;
    if (param) {
      uint32_t offset = w[3] & 0x3fff;
      bad |= (w[3] >> 14) || w[5] || w[6] || rows != 1 || (offset % 32);
      bad |= offset + row_bytes > kParamBytes;
      bad |= mem + row_bytes > kMemTop;
      s.xfer = {mem, kParamBase + offset, row_bytes, 1, 0, 0};
      s.wr = {true, kParamBase + offset, kParamBase + offset + row_bytes};
    } else {
      uint32_t spad = w[3] & 0x1fffff, spad_stride = w[6] & 0x1fffff, mem_stride = w[5];
      bad |= (w[3] >> 21) || (w[6] >> 21) || rows == 0;
      bad |= (spad % 32) || (spad_stride % 32) || (mem_stride % 32);
      uint64_t spad_end = spad + static_cast<uint64_t>(rows ? rows - 1 : 0) * spad_stride + row_bytes;
      uint64_t mem_end = mem + static_cast<uint64_t>(rows ? rows - 1 : 0) * mem_stride + row_bytes;
      bad |= !in_act(spad, spad_end) || mem_end > kMemTop;
      if (!bad) nofit |= !fits_build(spad, spad_end);
      s.xfer = {mem, spad, row_bytes, rows, mem_stride, spad_stride};
      Range spad_range{true, spad, spad_end};
      if (s.kind == Kind::kLoad)
        s.wr = spad_range;
      else
        s.rd0 = spad_range;
      s.mem = {true, mem, mem_end};
      s.mem_write = s.kind == Kind::kStore;
    }
    if (param) s.mem = {true, mem, mem + row_bytes};
  } else if (op == kOpGemm) {
    s.kind = Kind::kGemm;
    GemmArgs& g = s.gemm;
    g.gelu = flags & 1;
    g.residual = (flags >> 1) & 1;
    g.weights = w[1] | (static_cast<uint64_t>(w[2] & 0xff) << 32);
    g.tag = w[2] >> 16;
    g.x = w[3] & 0x1fffff;
    g.y = w[4] & 0x1fffff;
    g.r = w[5] & 0x1fffff;
    g.k = w[6] & 0xffff;
    g.n = w[6] >> 16;
    g.x_pitch = w[7] & 0xffff;
    g.y_pitch = w[7] >> 16;
    g.factor = w[8];
    g.shift = w[9] & 0x3f;
    g.rshift = (w[9] >> 8) & 0x3f;
    g.rscale = (w[9] >> 16) & 0xff;
    g.sub_blocks = w[10] & 0xff;
    bad |= (flags >> 2) || (g.gelu && g.residual) || upper;
    bad |= (g.weights % 32) || ((w[2] >> 8) & 0xff);
    bad |= (w[3] >> 21) || (w[4] >> 21) || (w[5] >> 21);
    bad |= (g.x % 32) || (g.y % 32) || (g.r % 32);
    auto dim_bad = [](uint32_t d) { return d < 32 || d > 4096 || d % 32; };
    bad |= dim_bad(g.k) || dim_bad(g.n);
    bad |= (g.x_pitch % 32) || (g.y_pitch % 32) || g.x_pitch < g.k || g.y_pitch < g.n;
    bad |= ((w[9] >> 6) & 3) || ((w[9] >> 14) & 3) || (w[9] >> 24);
    g.rows = rows_field;
    bad |= (w[10] >> 8) || g.sub_blocks == 0 || !zero_from(12) || rows_bad;
    uint64_t x_end = span(g.x, rows, g.x_pitch, g.k).hi;
    uint64_t y_end = span(g.y, rows, g.y_pitch, g.n).hi;
    uint64_t r_end = span(g.r, rows, g.y_pitch, g.n).hi;
    s.blocks = g.n / kNumPe;
    s.k_chunks = g.k / kPeMults;
    s.payload = g.k * kNumPe / 2 + 4 * kNumPe;
    if (!bad) {
      bad |= !in_act(g.x, x_end) || !in_act(g.y, y_end);
      bad |= g.y < x_end && g.x < y_end;
      if (g.residual) bad |= !in_act(g.r, r_end) || (g.y < r_end && g.r < y_end);
      bad |= g.weights + static_cast<uint64_t>(s.blocks) * (32 + s.payload) > kMemTop;
    }
    if (!bad) {
      uint32_t sub_eff = std::min(g.sub_blocks, s.blocks);
      nofit |= (g.k % kPeMults) || (g.n % kNumPe);
      nofit |= static_cast<uint64_t>(sub_eff) * s.payload > kHalfBytes;
      nofit |= !fits_build(g.x, x_end) || !fits_build(g.y, y_end);
      if (g.residual) nofit |= !fits_build(g.r, r_end);
    }
    s.rd0 = {true, g.x, x_end};
    s.wr = {true, g.y, y_end};
    if (g.residual) s.rd1 = {true, g.r, r_end};
    if (g.gelu) s.rd1 = {true, kParamBase, kParamBase + 256};
  } else if (op == kOpBoundary || op == kOpEnd) {
    s.kind = op == kOpEnd ? Kind::kEnd : Kind::kBoundary;
    bad |= flags || upper || !zero_from(1);
  } else if (op == kOpQk || op == kOpAv) {
    bool qk = op == kOpQk;
    s.kind = qk ? Kind::kQk : Kind::kAv;
    AttnArgs& t = s.attn;
    t.a = w[3] & 0x1fffff;
    t.c = w[4] & 0x1fffff;
    t.b = w[5] & 0x1fffff;
    t.head = w[6] & 0xffff;
    t.pitch_lo = w[7] & 0xffff;
    t.pitch_hi = w[7] >> 16;
    t.factor = w[8];
    t.shift = w[9] & 0x3f;
    t.rows = rows_field;
    uint32_t dh = t.head, pitch_a = t.pitch_lo, pitch_b = qk ? t.pitch_lo : t.pitch_hi, pitch_c = t.pitch_hi;
    bad |= flags || upper || w[1] || w[2] || (w[3] >> 21) || (w[4] >> 21) || (w[5] >> 21) || (w[6] >> 16);
    bad |= (w[9] >> 6) || w[10] || !zero_from(12) || rows_bad;
    bad |= (t.pitch_lo % 32) || (t.pitch_hi % 32);
    bad |= static_cast<uint64_t>(dh) * shape.heads != shape.hidden;
    if (qk) {
      // Q and K are head columns, S is a whole row of keys
      bad |= (t.a % 4) || (t.b % 4) || (t.c % 32) || t.pitch_lo < dh || t.pitch_hi < seq_len;
    } else {
      bad |= (t.a % 32) || (t.b % 4) || (t.c % 4) || t.pitch_lo < seq_len || t.pitch_hi < dh;
    }
    Range a = span(t.a, rows, pitch_a, qk ? dh : seq_len);
    Range b = span(t.b, seq_len, pitch_b, dh);
    Range c = span(t.c, rows, pitch_c, qk ? seq_len : dh);
    bad |= !in_act(a) || !in_act(b) || !in_act(c) || overlaps(c, a) || overlaps(c, b);
    nofit |= !fits_build(a) || !fits_build(b) || !fits_build(c);
    s.rd0 = a;
    s.rd1 = b;
    s.wr = c;
    s.k_chunks = ceil_div(qk ? dh : seq_len, kHalf);
    s.blocks = ceil_div(qk ? seq_len : dh, kNumPe);
  } else if (op == kOpSoftmax || op == kOpLayernorm) {
    bool softmax = op == kOpSoftmax;
    s.kind = softmax ? Kind::kSoftmax : Kind::kLayernorm;
    RowArgs& r = s.row;
    r.src = w[3] & 0x1fffff;
    r.dst = w[4] & 0x1fffff;
    r.src_pitch = w[7] & 0xffff;
    r.dst_pitch = w[7] >> 16;
    r.rows = rows_field;
    uint32_t bytes = softmax ? seq_len : shape.hidden;
    bad |= flags || upper || w[1] || w[2] || (w[3] >> 21) || (w[4] >> 21) || w[8] || w[10];
    bad |= !zero_from(12) || rows_bad;
    bad |= (r.src % 32) || (r.dst % 32) || (r.src_pitch % 32) || (r.dst_pitch % 32);
    bad |= r.src_pitch < bytes || r.dst_pitch < bytes;
    if (softmax) {
      bad |= w[5] || w[6] || w[9];
    } else {
      r.gamma = w[5] & 0x3fff;
      r.beta = w[6] & 0x3fff;
      r.shift = w[9] & 0x3f;
      bad |= (w[5] >> 14) || (w[6] >> 14) || (w[9] >> 6) || (r.gamma % 32) || (r.beta % 32);
      bad |= r.gamma + shape.hidden > kParamBytes || r.beta + shape.hidden > kParamBytes;
    }
    Range a = span(r.src, rows, r.src_pitch, bytes);
    Range c = span(r.dst, rows, r.dst_pitch, bytes);
    bool in_place = r.src == r.dst && r.src_pitch == r.dst_pitch;
    bad |= !in_act(a) || !in_act(c) || (!in_place && overlaps(a, c));
    nofit |= !fits_build(a) || !fits_build(c);
    unbuilt = softmax ? !kHasSoftmax : !kHasLayernorm;
    s.rd0 = a;
    s.wr = c;
    if (softmax) {
      s.rd1 = {true, kParamBase + kExpTable, kParamBase + kExpTable + 256};
    } else {
      s.rd1 = {true, kParamBase + r.gamma, kParamBase + r.gamma + shape.hidden};
      s.rd2 = {true, kParamBase + r.beta, kParamBase + r.beta + shape.hidden};
    }
  } else {
    bad = true;
  }
  s.code = bad ? kEvBadInstr : unbuilt ? kEvNotBuilt : nofit ? kEvNoFit : kEvNone;
  return s;
}

inline bool range_conflict(const Step& older, const Step& newer) {
  if (overlaps(newer.rd0, older.wr) || overlaps(newer.rd1, older.wr) || overlaps(newer.rd2, older.wr))
    return true;
  return overlaps(newer.wr, older.wr) || overlaps(newer.wr, older.rd0) || overlaps(newer.wr, older.rd1) ||
         overlaps(newer.wr, older.rd2);
}

inline bool memory_conflict(const Step& older, const Step& newer) {
  return older.mem.en && newer.mem.en && (older.mem_write || newer.mem_write) && overlaps(older.mem, newer.mem);
}

// a STORE whose last beat has left the scratchpad holds only its memory range
inline bool steps_conflict(const Step& older, const Step& newer, bool older_read_done = false) {
  return (!older_read_done && range_conflict(older, newer)) || memory_conflict(older, newer);
}

// the port that starts a step; steps of one port start in program order
enum class Port { kLoad, kStore, kArray, kSoftmax, kLayernorm, kFence };

inline Port port_of(Kind kind) {
  switch (kind) {
    case Kind::kLoad:
    case Kind::kParam: return Port::kLoad;
    case Kind::kStore: return Port::kStore;
    case Kind::kGemm:
    case Kind::kQk:
    case Kind::kAv: return Port::kArray;
    case Kind::kSoftmax: return Port::kSoftmax;
    case Kind::kLayernorm: return Port::kLayernorm;
    default: return Port::kFence;
  }
}

constexpr int kWindow = 8;

// expected port traffic of one attempt, from its first instruction on
// the biases are read only in 8x4 mode and the K or V pitch only in the 8x8 modes
struct TileCmd {
  int step;
  int half;
  uint32_t block;
  uint32_t mode, bank, first, last, w_addr, w_pitch, bias_en, bias_addr, x_addr, x_pitch, rows, rows_valid,
      k_valid, n_valid;
  bool operator==(const TileCmd& o) const {
    return mode == o.mode && bank == o.bank && first == o.first && last == o.last && w_addr == o.w_addr &&
           (mode == 0 || w_pitch == o.w_pitch) && bias_en == o.bias_en &&
           (!bias_en || bias_addr == o.bias_addr) && x_addr == o.x_addr && x_pitch == o.x_pitch &&
           rows == o.rows && rows_valid == o.rows_valid && k_valid == o.k_valid && n_valid == o.n_valid;
  }
};

// the residual fields mean nothing in the 8x8 modes
struct Context {
  int step;
  bool last_pass;
  uint32_t mode, bank, dst, pitch, rows_valid, cols_valid, factor, shift, gelu, gelu_load, residual,
      res_addr, res_scale, res_shift;
  bool operator==(const Context& o) const {
    return mode == o.mode && bank == o.bank && dst == o.dst && pitch == o.pitch &&
           rows_valid == o.rows_valid && cols_valid == o.cols_valid && factor == o.factor &&
           shift == o.shift && gelu == o.gelu && gelu_load == o.gelu_load && residual == o.residual &&
           (mode != 0 || (res_addr == o.res_addr && res_scale == o.res_scale && res_shift == o.res_shift));
  }
};

struct RowCmd {
  int step;
  uint32_t src, dst, src_pitch, dst_pitch, rows, size, gamma, beta, shift;
  bool operator==(const RowCmd& o) const {
    return src == o.src && dst == o.dst && src_pitch == o.src_pitch && dst_pitch == o.dst_pitch &&
           rows == o.rows && size == o.size && gamma == o.gamma && beta == o.beta && shift == o.shift;
  }
};

struct WeightCmd {
  int step;
  uint64_t mem;
  uint32_t spad, payload, blocks, tag, first;
  bool operator==(const WeightCmd& o) const {
    return mem == o.mem && spad == o.spad && payload == o.payload && blocks == o.blocks &&
           tag == o.tag && first == o.first;
  }
};

struct XferCmd {
  int step;
  Xfer xfer;
  bool operator==(const XferCmd& o) const {
    return xfer.mem == o.xfer.mem && xfer.spad == o.xfer.spad &&
           xfer.row_bytes == o.xfer.row_bytes && xfer.rows == o.xfer.rows &&
           xfer.mem_stride == o.xfer.mem_stride && xfer.spad_stride == o.xfer.spad_stride;
  }
};

struct Plan {
  std::vector<Step> steps;  // indexed by instruction index
  int first = 0;            // checkpoint the attempt starts from
  int stop = -1;            // END or the faulting instruction
  uint8_t code = kEvNone;   // event of the faulting instruction
  uint64_t code_addr = 0;
  std::vector<XferCmd> loads, stores;
  std::vector<WeightCmd> weights;
  std::vector<TileCmd> tiles;
  std::vector<Context> contexts;
  std::vector<RowCmd> softmax, layernorm;
};

inline Plan plan_attempt(const std::vector<Instr>& program, uint64_t prog_addr, const Shape& shape,
                         int first) {
  const uint32_t seq_len = shape.seq;
  Plan p;
  p.first = first;
  p.steps.resize(program.size());
  uint32_t sub_stage = 0, pass = 0;
  int index = first;
  for (;; ++index) {
    if (index >= static_cast<int>(program.size())) {
      p.stop = index;
      p.code = kEvBadInstr;
      p.code_addr = prog_addr + 64ull * index;
      break;
    }
    Step s = decode(program[index], index, shape);
    p.steps[index] = s;
    if (s.code != kEvNone) {
      p.stop = index;
      p.code = s.code;
      p.code_addr = prog_addr + 64ull * index;
      break;
    }
    if (s.kind == Kind::kEnd) {
      p.stop = index;
      break;
    }
    if (s.kind == Kind::kLoad || s.kind == Kind::kParam) p.loads.push_back({index, s.xfer});
    if (s.kind == Kind::kStore) p.stores.push_back({index, s.xfer});
    if (s.kind == Kind::kSoftmax) {
      const RowArgs& r = s.row;
      p.softmax.push_back({index, r.src, r.dst, r.src_pitch, r.dst_pitch, s.rows, seq_len, 0, 0, 0});
    }
    if (s.kind == Kind::kLayernorm) {
      const RowArgs& r = s.row;
      p.layernorm.push_back(
          {index, r.src, r.dst, r.src_pitch, r.dst_pitch, s.rows, shape.hidden, r.gamma, r.beta, r.shift});
    }
    uint32_t chunks = ceil_div(s.rows, kPsumRows);
    if (s.kind == Kind::kQk || s.kind == Kind::kAv) {
      // QK: blocks of NUM_PE keys, K chunks of head dimensions, Q streamed.
      // AV: blocks of NUM_PE output dimensions, K chunks of keys, P streamed.
      bool qk = s.kind == Kind::kQk;
      const AttnArgs& t = s.attn;
      uint32_t dh = t.head;
      uint32_t pitch_a = t.pitch_lo, pitch_b = qk ? t.pitch_lo : t.pitch_hi, pitch_c = t.pitch_hi;
      uint32_t k_total = qk ? dh : seq_len, n_total = qk ? seq_len : dh;
      for (uint32_t nt = 0; nt < s.blocks; ++nt) {
        uint32_t n_valid = std::min(kNumPe, n_total - nt * kNumPe);
        for (uint32_t chunk = 0; chunk < chunks; ++chunk) {
          uint32_t rows_valid = std::min(kPsumRows, s.rows - chunk * kPsumRows);
          uint32_t bank = pass % 2;
          Context c{};
          c.step = index;
          c.last_pass = nt + 1 == s.blocks && chunk + 1 == chunks;
          c.mode = qk ? 1 : 2;
          c.bank = bank;
          c.dst = t.c + chunk * kPsumRows * pitch_c + nt * kNumPe;
          c.pitch = pitch_c;
          c.rows_valid = rows_valid;
          c.cols_valid = n_valid;
          c.factor = t.factor;
          c.shift = t.shift;
          p.contexts.push_back(c);
          for (uint32_t kc = 0; kc < s.k_chunks; ++kc) {
            TileCmd tc{};
            tc.step = index;
            tc.half = -1;
            tc.block = nt;
            tc.mode = c.mode;
            tc.bank = bank;
            tc.first = kc == 0;
            tc.last = kc + 1 == s.k_chunks;
            tc.w_addr = qk ? t.b + nt * kNumPe * pitch_b + kc * kHalf : t.b + kc * kHalf * pitch_b + nt * kNumPe;
            tc.w_pitch = pitch_b;
            tc.bias_en = 0;
            tc.x_addr = t.a + chunk * kPsumRows * pitch_a + kc * kHalf;
            tc.x_pitch = pitch_a;
            tc.rows_valid = rows_valid;
            tc.rows = std::max(kMinRows, rows_valid);
            tc.k_valid = std::min(kHalf, k_total - kc * kHalf);
            tc.n_valid = n_valid;
            p.tiles.push_back(tc);
          }
          ++pass;
        }
      }
      continue;
    }
    if (s.kind != Kind::kGemm) continue;

    const GemmArgs& g = s.gemm;
    for (uint32_t firstb = 0; firstb < s.blocks; firstb += g.sub_blocks) {
      uint32_t count = std::min(g.sub_blocks, s.blocks - firstb);
      uint32_t half = (sub_stage + firstb / g.sub_blocks) % 2;
      p.weights.push_back({index, g.weights + static_cast<uint64_t>(firstb) * (32 + s.payload),
                           kHalfBase[half], s.payload, count, g.tag, firstb});
    }
    for (uint32_t nt = 0; nt < s.blocks; ++nt) {
      uint32_t half = (sub_stage + nt / g.sub_blocks) % 2;
      uint32_t in_sub = nt % g.sub_blocks;
      uint32_t block_base = kHalfBase[half] + in_sub * s.payload;
      for (uint32_t chunk = 0; chunk < chunks; ++chunk) {
        uint32_t rows_valid = std::min(kPsumRows, s.rows - chunk * kPsumRows);
        uint32_t bank = pass % 2;
        bool last_pass = nt + 1 == s.blocks && chunk + 1 == chunks;
        p.contexts.push_back({index, last_pass, 0, bank, g.y + chunk * kPsumRows * g.y_pitch + nt * kNumPe,
                              g.y_pitch, rows_valid, kNumPe, g.factor, g.shift, g.gelu ? 1u : 0u,
                              (g.gelu && nt == 0 && chunk == 0) ? 1u : 0u, g.residual ? 1u : 0u,
                              g.r + chunk * kPsumRows * g.y_pitch + nt * kNumPe, g.rscale, g.rshift});
        for (uint32_t kc = 0; kc < s.k_chunks; ++kc) {
          TileCmd t{};
          t.step = index;
          t.half = half;
          t.block = nt;
          t.bank = bank;
          t.first = kc == 0;
          t.last = kc + 1 == s.k_chunks;
          t.w_addr = block_base + kc * kTileBytes;
          t.bias_en = t.first;
          t.bias_addr = block_base + s.k_chunks * kTileBytes;
          t.x_addr = g.x + chunk * kPsumRows * g.x_pitch + kc * kPeMults;
          t.x_pitch = g.x_pitch;
          t.rows_valid = rows_valid;
          t.rows = std::max(kMinRows, rows_valid);
          t.k_valid = kPeMults;
          t.n_valid = kNumPe;
          p.tiles.push_back(t);
        }
        ++pass;
      }
    }
    sub_stage += (s.blocks + g.sub_blocks - 1) / g.sub_blocks;
  }
  return p;
}

}  // namespace ref

#endif
