#include "smn_model.h"

#include <algorithm>

namespace smn {

namespace {

bool aligned(uint64_t value, uint64_t unit) { return value % unit == 0; }

bool size_step(unsigned value, unsigned low, unsigned high, unsigned step) {
  return value >= low && value <= high && value % step == 0;
}

}  // namespace

Model::Model(const Build& build) : build_(build) { reset(); }

void Model::reset() {
  ring_base_ = 0;
  ring_size_ = 0;
  head_ = 0;
  tail_ = 0;
  empty_after_head_ = false;
  retry_limit_ = 2;
  halted_ = false;
  last_status_ = 0;
  last_tag_ = 0;
  jobs_done_ = 0;
  sat_total_ = 0;
  sat_total_exact_ = true;
  array_rows_ = 0;
  faults_.clear();
  clear_scratchpad();
}

void Model::engine_reset() {
  halted_ = false;
  clear_scratchpad();
}

void Model::clear_scratchpad() {
  spad_.assign(kSpadActEnd, 0);
  param_.assign(kParamBytes, 0);
}

void Model::set_ring(uint64_t base, unsigned size) {
  ring_base_ = base & ((1ull << 40) - 64);
  ring_size_ = size & 0xffff;
  head_ = 0;
  tail_ = 0;
  empty_after_head_ = false;
}

// A tail moved back onto the slot of a job whose fetch has started leaves
// that job to run and retire, and the ring is empty once it has.
void Model::set_tail(unsigned tail, bool head_active) {
  if (tail >= ring_size_) return;
  empty_after_head_ = head_active && tail == head_ && head_ != tail_;
  if (!empty_after_head_) tail_ = tail;
}

void Model::log_fault(const Fault& fault) { faults_.push_back(fault); }

// region checks

SpadRange spad_range(uint32_t address, unsigned rows, unsigned row_bytes, uint32_t pitch) {
  SpadRange range;
  range.start = address;
  range.end = address + static_cast<uint64_t>(rows ? rows - 1 : 0) * pitch + row_bytes;
  return range;
}

bool psum_read_fault(unsigned bank, unsigned row, const std::vector<unsigned>& columns, Fault& fault) {
  if (columns.empty()) return false;
  unsigned lowest = *std::min_element(columns.begin(), columns.end());
  fault = Fault();
  fault.code = kEvPsumParity;
  fault.unit = kUnitAccum;
  fault.address = (static_cast<uint64_t>(bank & 1) << 14) | ((row & 0x3f) << 8) | (lowest & 0xff);
  return true;
}

int Model::region_code(const SpadRange& range) const {
  const uint64_t group_bytes = 1ull << 17;
  const uint64_t built_bytes = 64ull * build_.spad_depth;
  if (range.start < kSpadActBase || range.end > kSpadActEnd) return kEvBadInstr;
  for (uint64_t group = range.start / group_bytes; group * group_bytes < range.end; ++group) {
    uint64_t base = group * group_bytes;
    if (std::min(range.end, base + group_bytes) > base + built_bytes) return kEvNoFit;
  }
  return 0;
}

unsigned Model::step_rows(const JobContext& job, const Instr& instr) const {
  unsigned rows = instr.word[11] & 0x3ff;
  return rows ? rows : job.desc.seq;
}

// descriptor and mask

bool Model::check_descriptor(JobContext& job, Fault& fault) {
  uint32_t w[8];
  for (unsigned i = 0; i < 8; ++i) w[i] = memory.read32(job.slot_address + 4 * i);

  Descriptor& d = job.desc;
  d.tag = w[0];
  d.prog = w[1] | (static_cast<uint64_t>(w[2] & 0xff) << 32);
  d.prog_len = w[2] >> 16;
  d.mask = w[3] | (static_cast<uint64_t>(w[4] & 0xff) << 32);
  d.seq = w[5] & 0x3ff;
  d.heads = (w[5] >> 16) & 0x1f;
  d.hidden = w[6] & 0x7ff;
  d.ffn = (w[6] >> 16) & 0x1fff;

  bool ok = aligned(d.prog, 64) && (w[2] & 0xff00) == 0 && d.prog_len >= 1 &&
            aligned(d.mask, 64) && (w[4] & 0xffffff00) == 0 &&
            d.seq >= 8 && d.seq <= 512 && (w[5] & 0xfc00) == 0 &&
            d.heads >= 1 && d.heads <= 16 && (w[5] & 0xffe00000) == 0 &&
            size_step(d.hidden, 64, 1024, 64) && (w[6] & 0xf800) == 0 &&
            size_step(d.ffn, 32, 4096, 32) && (w[6] & 0xe0000000) == 0 && w[7] == 0 &&
            d.hidden % d.heads == 0;
  if (!ok) {
    fault = {kEvBadDesc, kUnitCmdq, job.slot_address, 0, d.tag};
    return false;
  }
  return true;
}

bool Model::check_mask(JobContext& job, Fault& fault) {
  const Descriptor& d = job.desc;
  job.valid.assign(d.seq, false);
  bool any = false;
  for (unsigned t = 0; t < d.seq; ++t) {
    job.valid[t] = (memory.read8(d.mask + t / 8) >> (t % 8)) & 1;
    any = any || job.valid[t];
  }
  if (!any) {
    fault = {kEvMaskEmpty, kUnitCmdq, d.mask, 0, d.tag};
    return false;
  }
  return true;
}

// instruction checks

// Returns the code of a QK, AV, SOFTMAX or LAYERNORM step: BAD_INSTR for a
// rule of the format, then NOT_BUILT, then NO_FIT.
int Model::check_row_step(const JobContext& job, const Instr& instr) const {
  const auto& w = instr.word;
  uint8_t opcode = w[0] & 0xff;
  uint8_t flags = (w[0] >> 8) & 0xff;
  unsigned seq = job.desc.seq;
  unsigned hidden = job.desc.hidden;
  unsigned dh = hidden / job.desc.heads;
  unsigned rows = step_rows(job, instr);
  auto zero = [&](std::initializer_list<unsigned> words) {
    for (unsigned i : words) {
      if (w[i]) return false;
    }
    return true;
  };

  bool ok = (w[0] >> 16) == 0 && flags == 0 && zero({1, 2, 10, 12, 13, 14, 15}) && (w[11] >> 10) == 0 &&
            (w[11] & 0x3ff) <= seq && (w[3] >> 21) == 0 && (w[4] >> 21) == 0;
  std::vector<SpadRange> ranges;
  bool overlapping = false;
  bool built = false;

  switch (opcode) {
    case kOpQk:
    case kOpAv: {
      uint32_t first = w[3];
      uint32_t out = w[4];
      uint32_t keys = w[5];
      unsigned first_pitch = w[7] & 0xffff;
      unsigned second_pitch = w[7] >> 16;
      ok = ok && (w[5] >> 21) == 0 && (w[6] >> 16) == 0 && (w[6] & 0xffff) == dh && (w[9] >> 6) == 0 &&
           first_pitch % 32 == 0 && second_pitch % 32 == 0;
      if (opcode == kOpQk) {
        // Q and K share the first pitch, S has the second
        ok = ok && first % 4 == 0 && keys % 4 == 0 && out % 32 == 0 && first_pitch >= dh && second_pitch >= seq;
        SpadRange q = spad_range(first, rows, dh, first_pitch);
        SpadRange k = spad_range(keys, seq, dh, first_pitch);
        SpadRange s = spad_range(out, rows, seq, second_pitch);
        ranges = {q, k, s};
        overlapping = overlap(s, q) || overlap(s, k);
        built = this->built.qk;
      } else {
        // P has the first pitch, V and O the second
        ok = ok && first % 32 == 0 && keys % 4 == 0 && out % 4 == 0 && first_pitch >= seq && second_pitch >= dh;
        SpadRange p = spad_range(first, rows, seq, first_pitch);
        SpadRange v = spad_range(keys, seq, dh, second_pitch);
        SpadRange o = spad_range(out, rows, dh, second_pitch);
        ranges = {p, v, o};
        overlapping = overlap(o, p) || overlap(o, v);
        built = this->built.av;
      }
      break;
    }
    case kOpSoftmax: {
      unsigned s_pitch = w[7] & 0xffff;
      unsigned p_pitch = w[7] >> 16;
      ok = ok && zero({5, 6, 8, 9}) && w[3] % 32 == 0 && w[4] % 32 == 0 && s_pitch % 32 == 0 && p_pitch % 32 == 0 &&
           s_pitch >= seq && p_pitch >= seq;
      SpadRange s = spad_range(w[3], rows, seq, s_pitch);
      SpadRange p = spad_range(w[4], rows, seq, p_pitch);
      ranges = {s, p};
      overlapping = !(w[3] == w[4] && s_pitch == p_pitch) && overlap(s, p);
      built = this->built.softmax;
      break;
    }
    case kOpLayernorm: {
      unsigned src_pitch = w[7] & 0xffff;
      unsigned dst_pitch = w[7] >> 16;
      uint32_t gamma = w[5] & 0x3fff;
      uint32_t beta = w[6] & 0x3fff;
      ok = ok && zero({8}) && (w[5] >> 14) == 0 && (w[6] >> 14) == 0 && (w[9] >> 6) == 0 && w[3] % 32 == 0 &&
           w[4] % 32 == 0 && gamma % 32 == 0 && beta % 32 == 0 && src_pitch % 32 == 0 && dst_pitch % 32 == 0 &&
           src_pitch >= hidden && dst_pitch >= hidden && gamma + hidden <= kParamBytes && beta + hidden <= kParamBytes;
      SpadRange src = spad_range(w[3], rows, hidden, src_pitch);
      SpadRange dst = spad_range(w[4], rows, hidden, dst_pitch);
      ranges = {src, dst};
      overlapping = !(w[3] == w[4] && src_pitch == dst_pitch) && overlap(src, dst);
      built = this->built.layernorm;
      break;
    }
    default:
      return kEvBadInstr;
  }

  int fit = 0;
  for (const SpadRange& range : ranges) {
    int code = region_code(range);
    if (code == kEvBadInstr) ok = false;
    if (code == kEvNoFit) fit = kEvNoFit;
  }
  if (!ok || overlapping) return kEvBadInstr;
  if (!built) return kEvNotBuilt;
  return fit;
}

bool Model::check_instr(const JobContext& job, const Instr& instr, uint64_t address,
                        Fault& fault) const {
  const auto& w = instr.word;
  uint8_t opcode = w[0] & 0xff;
  uint8_t flags = (w[0] >> 8) & 0xff;
  unsigned seq = job.desc.seq;
  int code = 0;

  auto reserved_from = [&](unsigned first) {
    for (unsigned i = first; i < 16; ++i) {
      if (w[i]) return true;
    }
    return false;
  };

  if ((w[0] >> 16) != 0) code = kEvBadInstr;

  switch (opcode) {
    case kOpLoad:
    case kOpStore: {
      unsigned row_bytes = w[4] & 0xffff;
      unsigned rows = w[4] >> 16;
      uint32_t spad = w[3] & 0x1fffff;
      uint32_t spad_stride = w[6] & 0x1fffff;
      bool ok = flags == 0 && aligned(w[1], 32) && (w[2] >> 8) == 0 && (w[3] >> 21) == 0 &&
                aligned(spad, 32) && row_bytes != 0 && aligned(row_bytes, 32) && rows >= 1 &&
                aligned(w[5], 32) && (w[6] >> 21) == 0 && aligned(spad_stride, 32) &&
                !reserved_from(7);
      if (!ok) {
        code = kEvBadInstr;
      } else if (!code) {
        code = region_code(spad_range(spad, rows, row_bytes, spad_stride));
      }
      break;
    }
    case kOpLoadParam: {
      unsigned row_bytes = w[4] & 0xffff;
      unsigned rows = w[4] >> 16;
      uint32_t offset = w[3] & 0x3fff;
      bool ok = flags == 0 && aligned(w[1], 32) && (w[2] >> 8) == 0 && (w[3] >> 14) == 0 &&
                aligned(offset, 32) && row_bytes != 0 && aligned(row_bytes, 32) && rows == 1 &&
                offset + row_bytes <= kParamBytes && w[5] == 0 && !reserved_from(6);
      if (!ok) code = kEvBadInstr;
      break;
    }
    case kOpGemm: {
      GemmFields f = decode_gemm(instr);
      unsigned rows = step_rows(job, instr);
      bool ok = (flags & ~3u) == 0 && !(f.gelu && f.residual) && aligned(w[1], 32) &&
                (w[2] & 0xff00) == 0 && (w[3] >> 21) == 0 && (w[4] >> 21) == 0 &&
                (w[5] >> 21) == 0 && size_step(f.k, 32, 4096, 32) && size_step(f.n, 32, 4096, 32) &&
                aligned(f.x_addr, 32) && aligned(f.y_addr, 32) && aligned(f.x_pitch, 32) &&
                aligned(f.y_pitch, 32) && f.x_pitch >= f.k && f.y_pitch >= f.n &&
                (!f.residual || aligned(f.res_addr, 32)) && (w[9] & 0xff00c0c0) == 0 &&
                f.blocks_per_stage >= 1 && (w[10] >> 8) == 0 && (w[11] >> 10) == 0 &&
                (w[11] & 0x3ff) <= seq && !reserved_from(12);
      if (!ok || code) {
        code = kEvBadInstr;
        break;
      }

      SpadRange x = spad_range(f.x_addr, rows, f.k, f.x_pitch);
      SpadRange y = spad_range(f.y_addr, rows, f.n, f.y_pitch);
      SpadRange r = spad_range(f.res_addr, rows, f.n, f.y_pitch);
      int x_code = region_code(x);
      int y_code = region_code(y);
      int r_code = f.residual ? region_code(r) : 0;
      if (x_code == kEvBadInstr || y_code == kEvBadInstr || r_code == kEvBadInstr || overlap(y, x) ||
          (f.residual && overlap(y, r))) {
        code = kEvBadInstr;
        break;
      }

      unsigned blocks = f.n / build_.num_pe;
      uint64_t stage = static_cast<uint64_t>(std::min(f.blocks_per_stage, std::max(blocks, 1u))) *
                       weight_payload_bytes(build_, f.k);
      if (f.n % build_.num_pe || f.k % build_.num_pe || f.k % build_.pe_mults ||
          stage > 64ull * build_.spad_depth || x_code || y_code || r_code) {
        code = kEvNoFit;
      }
      break;
    }
    case kOpQk:
    case kOpAv:
    case kOpSoftmax:
    case kOpLayernorm:
      if (!code) code = check_row_step(job, instr);
      break;
    case kOpBoundary:
    case kOpEnd:
      if (flags != 0 || reserved_from(1)) code = kEvBadInstr;
      break;
    default:
      code = kEvBadInstr;
      break;
  }

  if (code) {
    fault = {static_cast<uint8_t>(code), kUnitCmdproc, address, 0, job.desc.tag};
    return false;
  }
  return true;
}

// steps

bool Model::execute(JobContext& job, unsigned index, const Instr& instr, uint64_t address,
                    Fault& fault) {
  (void)address;
  const auto& w = instr.word;
  uint8_t opcode = w[0] & 0xff;
  uint64_t mem = w[1] | (static_cast<uint64_t>(w[2] & 0xff) << 32);
  unsigned row_bytes = w[4] & 0xffff;
  unsigned rows = w[4] >> 16;

  switch (opcode) {
    case kOpLoad:
      for (unsigned r = 0; r < rows; ++r) {
        memory.read(mem + static_cast<uint64_t>(r) * w[5], &spad_[(w[3] & 0x1fffff) + r * (w[6] & 0x1fffff)],
                    row_bytes);
      }
      return true;
    case kOpStore:
      for (unsigned r = 0; r < rows; ++r) {
        uint64_t target = mem + static_cast<uint64_t>(r) * w[5];
        memory.write(target, &spad_[(w[3] & 0x1fffff) + r * (w[6] & 0x1fffff)], row_bytes);
        job.store_ranges.push_back({target, row_bytes});
      }
      return true;
    case kOpLoadParam:
      memory.read(mem, &param_[w[3] & 0x3fff], row_bytes);
      return true;
    case kOpGemm:
      return run_gemm(job, index, instr, fault);
    case kOpQk:
      run_qk(job, instr);
      return true;
    case kOpAv:
      run_av(job, instr);
      return true;
    case kOpSoftmax:
      run_softmax(job, instr);
      return true;
    case kOpLayernorm:
      run_layernorm(job, instr);
      return true;
    default:
      return true;
  }
}

bool Model::run_gemm(JobContext& job, unsigned index, const Instr& instr, Fault& fault) {
  GemmFields f = decode_gemm(instr);
  unsigned seq = step_rows(job, instr);
  unsigned blocks = f.n / build_.num_pe;
  unsigned payload = weight_payload_bytes(build_, f.k);
  unsigned tile_bytes = build_.num_pe * build_.pe_mults / 2;
  job.requant_seen = true;

  // weights, in block order, each checked before use
  std::vector<int8_t> w(static_cast<size_t>(f.k) * f.n);
  std::vector<int32_t> bias(f.n);
  for (unsigned b = 0; b < blocks; ++b) {
    uint64_t block = f.weight_addr + static_cast<uint64_t>(b) * (32 + payload);
    uint32_t length = memory.read32(block);
    uint32_t tag = memory.read32(block + 4);
    uint32_t crc = memory.read32(block + 8);
    if (length != payload || tag != ((static_cast<uint32_t>(f.weight_tag) << 16) | b)) {
      fault = {kEvTagMismatch, kUnitDma, block, 0, job.desc.tag};
      return false;
    }
    std::vector<uint8_t> body(payload);
    memory.read(block + 32, body.data(), payload);
    if (crc32_of(body.data(), payload) != crc) {
      fault = {kEvCrcMismatch, kUnitDma, block, 0, job.desc.tag};
      return false;
    }
    for (unsigned c = 0; c < f.k / build_.pe_mults; ++c) {
      for (unsigned p = 0; p < build_.num_pe; ++p) {
        for (unsigned m = 0; m < build_.pe_mults; ++m) {
          unsigned i = p * build_.pe_mults + m;
          uint8_t byte = body[c * tile_bytes + i / 2];
          uint8_t nibble = (i % 2) ? byte >> 4 : byte & 0xf;
          int8_t value = static_cast<int8_t>(nibble << 4) >> 4;
          w[static_cast<size_t>(c * build_.pe_mults + m) * f.n + b * build_.num_pe + p] = value;
        }
      }
    }
    for (unsigned p = 0; p < build_.num_pe; ++p) {
      bias[b * build_.num_pe + p] = static_cast<int32_t>(
          body[f.k * build_.num_pe / 2 + 4 * p] | (body[f.k * build_.num_pe / 2 + 4 * p + 1] << 8) |
          (body[f.k * build_.num_pe / 2 + 4 * p + 2] << 16) |
          (static_cast<uint32_t>(body[f.k * build_.num_pe / 2 + 4 * p + 3]) << 24));
    }
  }

  RequantParams params;
  params.factor = f.factor;
  params.shift = f.shift;
  params.gelu = f.gelu;
  params.residual = f.residual;
  params.res_scale = f.res_scale;
  params.res_shift = f.res_shift;

  std::vector<int8_t> y(static_cast<size_t>(seq) * f.n);
  for (unsigned i = 0; i < seq; ++i) {
    const int8_t* x = reinterpret_cast<const int8_t*>(&spad_[f.x_addr + i * f.x_pitch]);
    for (unsigned n = 0; n < f.n; ++n) {
      int32_t acc = 0;
      for (unsigned k = 0; k < f.k; ++k) acc += x[k] * w[static_cast<size_t>(k) * f.n + n];
      int8_t residual = f.residual ? static_cast<int8_t>(spad_[f.res_addr + i * f.y_pitch + n]) : 0;
      RequantResult result = requantize(acc, bias[n], residual, params, &param_[kParamGelu]);
      y[static_cast<size_t>(i) * f.n + n] = result.value;
      if (result.saturated) ++job.saturations;
    }
  }

  if (keep_traces) {
    GemmTrace trace;
    trace.job = job_count_;
    trace.instr = index;
    trace.rows = seq;
    trace.fields = f;
    for (unsigned i = 0; i < seq; ++i) {
      for (unsigned k = 0; k < f.k; ++k) {
        trace.x.push_back(static_cast<int8_t>(spad_[f.x_addr + i * f.x_pitch + k]));
      }
      for (unsigned n = 0; n < f.n; ++n) {
        trace.residual.push_back(f.residual ? static_cast<int8_t>(spad_[f.res_addr + i * f.y_pitch + n]) : 0);
      }
    }
    trace.w = w;
    trace.bias = bias;
    trace.y = y;
    trace.gelu.assign(param_.begin(), param_.begin() + 256);
    traces.push_back(trace);
  }

  for (unsigned i = 0; i < seq; ++i) {
    std::copy_n(&y[static_cast<size_t>(i) * f.n], f.n,
                reinterpret_cast<int8_t*>(&spad_[f.y_addr + i * f.y_pitch]));
  }
  job.array_rows += static_cast<uint64_t>(seq) * (f.k / build_.pe_mults) * blocks;
  return true;
}

// attention and row steps

void Model::run_qk(JobContext& job, const Instr& instr) {
  const auto& w = instr.word;
  uint32_t q_addr = w[3] & 0x1fffff;
  uint32_t s_addr = w[4] & 0x1fffff;
  uint32_t k_addr = w[5] & 0x1fffff;
  unsigned dh = w[6] & 0xffff;
  unsigned qk_pitch = w[7] & 0xffff;
  unsigned s_pitch = w[7] >> 16;
  RequantParams params;
  params.factor = static_cast<int32_t>(w[8]);
  params.shift = w[9] & 0x3f;
  unsigned seq = job.desc.seq;
  unsigned rows = step_rows(job, instr);
  job.requant_seen = true;
  std::vector<int8_t> out(static_cast<size_t>(rows) * seq);
  for (unsigned i = 0; i < rows; ++i) {
    for (unsigned j = 0; j < seq; ++j) {
      int32_t acc = 0;
      for (unsigned d = 0; d < dh; ++d) {
        int8_t q = static_cast<int8_t>(spad_[q_addr + i * qk_pitch + d]);
        int8_t k = static_cast<int8_t>(spad_[k_addr + j * qk_pitch + d]);
        acc += split_product(q, k);
      }
      RequantResult result = requantize(acc, 0, 0, params, nullptr);
      out[static_cast<size_t>(i) * seq + j] = result.value;
      if (result.saturated) ++job.saturations;
    }
  }
  for (unsigned i = 0; i < rows; ++i) {
    std::copy_n(&out[static_cast<size_t>(i) * seq], seq, reinterpret_cast<int8_t*>(&spad_[s_addr + i * s_pitch]));
  }
}

void Model::run_av(JobContext& job, const Instr& instr) {
  const auto& w = instr.word;
  uint32_t p_addr = w[3] & 0x1fffff;
  uint32_t o_addr = w[4] & 0x1fffff;
  uint32_t v_addr = w[5] & 0x1fffff;
  unsigned dh = w[6] & 0xffff;
  unsigned p_pitch = w[7] & 0xffff;
  unsigned vo_pitch = w[7] >> 16;
  RequantParams params;
  params.factor = static_cast<int32_t>(w[8]);
  params.shift = w[9] & 0x3f;
  unsigned seq = job.desc.seq;
  unsigned rows = step_rows(job, instr);
  job.requant_seen = true;
  std::vector<int8_t> out(static_cast<size_t>(rows) * dh);
  for (unsigned i = 0; i < rows; ++i) {
    for (unsigned d = 0; d < dh; ++d) {
      int32_t acc = 0;
      for (unsigned j = 0; j < seq; ++j) {
        int32_t p = spad_[p_addr + i * p_pitch + j];
        int8_t v = static_cast<int8_t>(spad_[v_addr + j * vo_pitch + d]);
        acc += split_product(p, v);
      }
      RequantResult result = requantize(acc, 0, 0, params, nullptr);
      out[static_cast<size_t>(i) * dh + d] = result.value;
      if (result.saturated) ++job.saturations;
    }
  }
  for (unsigned i = 0; i < rows; ++i) {
    std::copy_n(&out[static_cast<size_t>(i) * dh], dh, reinterpret_cast<int8_t*>(&spad_[o_addr + i * vo_pitch]));
  }
}

void Model::run_softmax(const JobContext& job, const Instr& instr) {
  const auto& w = instr.word;
  uint32_t s_addr = w[3] & 0x1fffff;
  uint32_t p_addr = w[4] & 0x1fffff;
  unsigned s_pitch = w[7] & 0xffff;
  unsigned p_pitch = w[7] >> 16;
  unsigned seq = job.desc.seq;
  unsigned rows = step_rows(job, instr);
  for (unsigned i = 0; i < rows; ++i) {
    std::vector<int8_t> row(seq);
    for (unsigned j = 0; j < seq; ++j) row[j] = static_cast<int8_t>(spad_[s_addr + i * s_pitch + j]);
    std::vector<uint8_t> p = softmax_row(row, job.valid, &param_[kParamExp]);
    std::copy(p.begin(), p.end(), &spad_[p_addr + i * p_pitch]);
  }
}

void Model::run_layernorm(const JobContext& job, const Instr& instr) {
  const auto& w = instr.word;
  uint32_t src = w[3] & 0x1fffff;
  uint32_t dst = w[4] & 0x1fffff;
  uint32_t gamma_offset = w[5] & 0x3fff;
  uint32_t beta_offset = w[6] & 0x3fff;
  unsigned src_pitch = w[7] & 0xffff;
  unsigned dst_pitch = w[7] >> 16;
  unsigned shift = w[9] & 0x3f;
  unsigned hidden = job.desc.hidden;
  unsigned rows = step_rows(job, instr);
  std::vector<int8_t> gamma(hidden);
  std::vector<int8_t> beta(hidden);
  for (unsigned k = 0; k < hidden; ++k) {
    gamma[k] = static_cast<int8_t>(param_[gamma_offset + k]);
    beta[k] = static_cast<int8_t>(param_[beta_offset + k]);
  }
  for (unsigned i = 0; i < rows; ++i) {
    std::vector<int8_t> row(hidden);
    for (unsigned k = 0; k < hidden; ++k) row[k] = static_cast<int8_t>(spad_[src + i * src_pitch + k]);
    std::vector<int8_t> y = layernorm_row(row, gamma, beta, shift);
    std::copy(y.begin(), y.end(), reinterpret_cast<int8_t*>(&spad_[dst + i * dst_pitch]));
  }
}

// attempts and retirement

Model::Outcome Model::run_attempt(JobContext& job, unsigned attempt, const JobScript& script) {
  Outcome outcome;
  auto injected = [&](int instr, Fault& fault) {
    for (const Injection& injection : script.injections) {
      if (injection.attempt == attempt && injection.instr == instr) {
        fault = {injection.code, injection.unit, injection.address, 0, job.desc.tag};
        return true;
      }
    }
    return false;
  };

  if (!job.started) {
    if (injected(kDescriptorFetch, outcome.fault)) return outcome;
    if (!check_descriptor(job, outcome.fault)) return outcome;
    if (injected(kMaskFetch, outcome.fault)) return outcome;
    if (!check_mask(job, outcome.fault)) return outcome;
    job.started = true;
  }

  job.saturations = 0;
  for (unsigned index = job.checkpoint;; ++index) {
    uint64_t address = job.desc.prog + static_cast<uint64_t>(index) * kInstrBytes;
    if (index >= job.desc.prog_len) {
      outcome.fault = {kEvBadInstr, kUnitCmdproc, address, 0, job.desc.tag};
      return outcome;
    }
    Instr instr = read_instr(memory, address);
    if (injected(static_cast<int>(index), outcome.fault)) {
      // a requantizing step stopped by a fault may have written and counted part of its output
      uint8_t opcode = instr.word[0] & 0xff;
      if (opcode == kOpGemm || opcode == kOpQk || opcode == kOpAv) job.requant_seen = true;
      return outcome;
    }

    if (!check_instr(job, instr, address, outcome.fault)) return outcome;
    if (!execute(job, index, instr, address, outcome.fault)) return outcome;

    uint8_t opcode = instr.word[0] & 0xff;
    if (opcode == kOpBoundary) job.checkpoint = index + 1;
    if (opcode == kOpEnd) {
      outcome.ok = true;
      return outcome;
    }
  }
}

JobResult Model::run_job(const JobScript& script) {
  JobResult result;
  JobContext job;
  result.slot = head_;
  job.slot_address = ring_base_ + static_cast<uint64_t>(head_) * kSlotBytes;
  // the tag stays zero until a descriptor arrives without an error
  job.desc.tag = 0;

  uint8_t status = 0;
  for (unsigned attempt = 0;; ++attempt) {
    if (static_cast<int>(attempt) == script.engine_reset_attempt ||
        static_cast<int>(attempt) == script.abort_attempt) {
      status = static_cast<int>(attempt) == script.abort_attempt ? kStatusAborted : kStatusEngineReset;
      // An abort during the fetch still receives the descriptor beats in
      // flight, unless the descriptor read of this attempt has an error.
      bool descriptor_error = false;
      for (const Injection& injection : script.injections) {
        if (injection.attempt == attempt && injection.instr == kDescriptorFetch) descriptor_error = true;
      }
      if (!job.started && !descriptor_error && !script.fetch_withdrawn) job.desc.tag = memory.read32(job.slot_address);
      result.saturations_exact = false;
      sat_total_exact_ = false;
      break;
    }

    Outcome outcome = run_attempt(job, attempt, script);
    if (outcome.ok) {
      status = kStatusOk;
      sat_total_ += job.saturations;
      array_rows_ += job.array_rows;
      break;
    }

    // a faulted attempt may have counted part of its saturations
    if (job.requant_seen) sat_total_exact_ = false;
    job.array_rows = 0;

    Fault fault = outcome.fault;
    // attempts are counted from one, so the first attempt's faults carry 1
    fault.attempt = static_cast<uint8_t>(result.retries + 1);
    fault.job_tag = job.desc.tag;
    log_fault(fault);
    if (!result.has_fault) {
      result.has_fault = true;
      result.first = fault;
    }

    uint8_t fault_class = class_of(fault.code);
    if (fault_class == 2 && result.retries < retry_limit_) {
      ++result.retries;
      continue;
    }
    if (fault_class == 2) {
      status = kStatusFailed;
    } else if (fault_class == 3) {
      status = kStatusRejected;
    } else {
      status = kStatusEngineFault;
      halted_ = true;
    }
    result.saturations_exact = !job.requant_seen;
    break;
  }

  result.tag = job.desc.tag;
  result.status = status;
  result.saturations = job.saturations;
  result.array_rows = job.array_rows;
  result.record = status != kStatusEngineFault && status != kStatusEngineReset;

  // the stores of a job that did not finish may have landed in part
  if (status != kStatusOk) {
    for (const auto& range : job.store_ranges) dont_care.fill(range.first, 1, range.second);
  }

  // The job's writes have landed, so its outputs stay as they are.
  if (script.record_withdrawn && result.record) {
    status = kStatusEngineReset;
    result.status = status;
    result.record = false;
  }

  if (result.record) {
    uint64_t record = job.slot_address + kRecordOffset;
    uint32_t word0 = status | (static_cast<uint32_t>(result.retries) << 8) | (1u << 31);
    if (result.has_fault) {
      word0 |= (static_cast<uint32_t>(result.first.code) << 16) |
               (static_cast<uint32_t>(result.first.unit & 0xf) << 24) |
               (static_cast<uint32_t>(class_of(result.first.code)) << 28);
    }
    memory.write32(record + 0x00, word0);
    memory.write32(record + 0x04, job.desc.tag);
    memory.write32(record + 0x08, job.saturations);
    memory.write32(record + 0x0c, 0);
    memory.write32(record + 0x10, result.has_fault ? static_cast<uint32_t>(result.first.address) : 0);
    memory.write32(record + 0x14, result.has_fault ? static_cast<uint32_t>(result.first.address >> 32) & 0xff : 0);
    memory.write32(record + 0x18, 0);
    memory.write32(record + 0x1c, 0);
    dont_care.fill(record + 0x0c, 1, 4);
    if (!result.saturations_exact) dont_care.fill(record + 0x08, 1, 4);
  }
  if (status == kStatusEngineReset) clear_scratchpad();

  // A failed record write is logged as a secondary RECORD_ERR, or as a
  // secondary AXI_TIMEOUT when it times out, and is not the job's first
  // fault. The job then counts as an engine fault.
  if (script.record_error && result.record) {
    dont_care.fill(job.slot_address + kRecordOffset, 1, 32);
    status = kStatusEngineFault;
    result.status = status;
    halted_ = true;
  }

  last_status_ = status | (static_cast<uint32_t>(result.retries) << 8);
  if (result.has_fault) {
    last_status_ |= (static_cast<uint32_t>(result.first.code) << 16) |
                    (static_cast<uint32_t>(result.first.unit & 0xf) << 24);
  }
  last_tag_ = job.desc.tag;
  ++jobs_done_;
  head_ = ring_size_ ? (head_ + 1) % ring_size_ : 0;
  if (empty_after_head_) tail_ = head_;
  empty_after_head_ = false;
  ++job_count_;
  return result;
}

}  // namespace smn
