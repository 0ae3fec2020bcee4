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

namespace ref {

constexpr uint32_t kNumPe = SMN_NUM_PE;
constexpr uint32_t kPeMults = SMN_PE_MULTS;
constexpr uint32_t kSpadDepth = SMN_SPAD_DEPTH;
constexpr uint32_t kPsumRows = 64;
constexpr uint32_t kMinRows = 8;
constexpr uint32_t kTileBytes = kNumPe * kPeMults / 2;
constexpr uint32_t kHalfBytes = 64 * kSpadDepth;
constexpr uint32_t kHalfBase[2] = {0x00000, 0x20000};
constexpr uint32_t kActLo = 0x40000;
constexpr uint32_t kActHi = 0x100000;
constexpr uint32_t kParamBase = 0x100000;
constexpr uint32_t kParamBytes = 16384;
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
  bool gelu = false, residual = false;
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

enum class Kind { kLoad, kStore, kParam, kGemm, kBoundary, kEnd };

struct Step {
  int index = 0;
  uint8_t code = kEvNone;
  Kind kind = Kind::kBoundary;
  Range rd0, rd1, wr, mem;
  bool mem_write = false;
  Xfer xfer;
  GemmArgs gemm;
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

inline Step decode(const Instr& in, int index, uint32_t seq_len) {
  Step s;
  s.index = index;
  const uint32_t* w = in.w;
  uint32_t op = w[0] & 0xff, flags = (w[0] >> 8) & 0xff, upper = w[0] >> 16;
  auto zero_from = [&](int first) {
    for (int i = first; i < 16; ++i)
      if (w[i]) return false;
    return true;
  };
  bool bad = false, nofit = false;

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
    bad |= (w[10] >> 8) || g.sub_blocks == 0 || !zero_from(11);
    uint64_t x_end = g.x + static_cast<uint64_t>(seq_len - 1) * g.x_pitch + g.k;
    uint64_t y_end = g.y + static_cast<uint64_t>(seq_len - 1) * g.y_pitch + g.n;
    uint64_t r_end = g.r + static_cast<uint64_t>(seq_len - 1) * g.y_pitch + g.n;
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
  } else if (op == kOpQk || op == kOpAv || op == kOpSoftmax || op == kOpLayernorm) {
    if (flags || upper) {
      bad = true;
    } else {
      s.code = kEvNotBuilt;
      return s;
    }
  } else {
    bad = true;
  }
  s.code = bad ? kEvBadInstr : (nofit ? kEvNoFit : kEvNone);
  return s;
}

inline bool steps_conflict(const Step& older, const Step& newer) {
  if (overlaps(newer.rd0, older.wr) || overlaps(newer.rd1, older.wr)) return true;
  if (overlaps(newer.wr, older.wr) || overlaps(newer.wr, older.rd0) || overlaps(newer.wr, older.rd1))
    return true;
  if (older.mem.en && newer.mem.en && (older.mem_write || newer.mem_write) &&
      overlaps(older.mem, newer.mem))
    return true;
  return false;
}

// expected port traffic of one attempt, from its first instruction on
struct TileCmd {
  int step;
  int half;
  uint32_t block;
  uint32_t bank, first, last, w_addr, bias_en, bias_addr, x_addr, x_pitch, rows, rows_valid;
  bool operator==(const TileCmd& o) const {
    return bank == o.bank && first == o.first && last == o.last && w_addr == o.w_addr &&
           bias_en == o.bias_en && bias_addr == o.bias_addr && x_addr == o.x_addr &&
           x_pitch == o.x_pitch && rows == o.rows && rows_valid == o.rows_valid;
  }
};

struct Context {
  int step;
  bool last_pass;
  uint32_t bank, dst, pitch, rows_valid, factor, shift, gelu, gelu_load, residual, res_addr,
      res_scale, res_shift;
  bool operator==(const Context& o) const {
    return bank == o.bank && dst == o.dst && pitch == o.pitch && rows_valid == o.rows_valid &&
           factor == o.factor && shift == o.shift && gelu == o.gelu && gelu_load == o.gelu_load &&
           residual == o.residual && res_addr == o.res_addr && res_scale == o.res_scale &&
           res_shift == o.res_shift;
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
};

inline Plan plan_attempt(const std::vector<Instr>& program, uint64_t prog_addr, uint32_t seq_len,
                         int first) {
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
    Step s = decode(program[index], index, seq_len);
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
    if (s.kind != Kind::kGemm) continue;

    const GemmArgs& g = s.gemm;
    uint32_t chunks = (seq_len + kPsumRows - 1) / kPsumRows;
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
        uint32_t rows_valid = std::min(kPsumRows, seq_len - chunk * kPsumRows);
        uint32_t bank = pass % 2;
        bool last_pass = nt + 1 == s.blocks && chunk + 1 == chunks;
        p.contexts.push_back({index, last_pass, bank, g.y + chunk * kPsumRows * g.y_pitch + nt * kNumPe,
                              g.y_pitch, rows_valid, g.factor, g.shift, g.gelu ? 1u : 0u,
                              (g.gelu && nt == 0 && chunk == 0) ? 1u : 0u, g.residual ? 1u : 0u,
                              g.r + chunk * kPsumRows * g.y_pitch + nt * kNumPe, g.rscale, g.rshift});
        for (uint32_t kc = 0; kc < s.k_chunks; ++kc) {
          TileCmd t;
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
