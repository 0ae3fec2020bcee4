#include "smn_image.h"

#include "smn_arith.h"

namespace smn {

namespace {

Instr copy_instr(uint8_t opcode, uint64_t mem, uint32_t spad, unsigned row_bytes, unsigned rows,
                 uint32_t mem_stride, uint32_t spad_stride) {
  Instr instr;
  instr.word[0] = opcode;
  instr.word[1] = static_cast<uint32_t>(mem);
  instr.word[2] = static_cast<uint32_t>(mem >> 32) & 0xff;
  instr.word[3] = spad & 0x1fffff;
  instr.word[4] = (row_bytes & 0xffff) | (rows << 16);
  instr.word[5] = mem_stride;
  instr.word[6] = spad_stride & 0x1fffff;
  return instr;
}

}  // namespace

Instr instr_load(uint64_t mem, uint32_t spad, unsigned row_bytes, unsigned rows, uint32_t mem_stride,
                 uint32_t spad_stride) {
  return copy_instr(kOpLoad, mem, spad, row_bytes, rows, mem_stride, spad_stride);
}

Instr instr_store(uint64_t mem, uint32_t spad, unsigned row_bytes, unsigned rows, uint32_t mem_stride,
                  uint32_t spad_stride) {
  return copy_instr(kOpStore, mem, spad, row_bytes, rows, mem_stride, spad_stride);
}

Instr instr_load_param(uint64_t mem, uint32_t offset, unsigned bytes) {
  Instr instr;
  instr.word[0] = kOpLoadParam;
  instr.word[1] = static_cast<uint32_t>(mem);
  instr.word[2] = static_cast<uint32_t>(mem >> 32) & 0xff;
  instr.word[3] = offset & 0x3fff;
  instr.word[4] = (bytes & 0xffff) | (1u << 16);
  return instr;
}

Instr instr_boundary() {
  Instr instr;
  instr.word[0] = kOpBoundary;
  return instr;
}

Instr instr_end() {
  Instr instr;
  instr.word[0] = kOpEnd;
  return instr;
}

Instr instr_gemm(const GemmFields& f) {
  Instr instr;
  instr.word[0] = kOpGemm | (f.gelu ? 1u << 8 : 0) | (f.residual ? 1u << 9 : 0);
  instr.word[1] = static_cast<uint32_t>(f.weight_addr);
  instr.word[2] = (static_cast<uint32_t>(f.weight_addr >> 32) & 0xff) |
                  (static_cast<uint32_t>(f.weight_tag) << 16);
  instr.word[3] = f.x_addr & 0x1fffff;
  instr.word[4] = f.y_addr & 0x1fffff;
  instr.word[5] = f.res_addr & 0x1fffff;
  instr.word[6] = (f.k & 0xffff) | (f.n << 16);
  instr.word[7] = (f.x_pitch & 0xffff) | (f.y_pitch << 16);
  instr.word[8] = static_cast<uint32_t>(f.factor);
  instr.word[9] = (f.shift & 0x3f) | ((f.res_shift & 0x3f) << 8) |
                  (static_cast<uint32_t>(f.res_scale) << 16);
  instr.word[10] = f.blocks_per_stage & 0xff;
  instr.word[11] = f.rows & 0x3ff;
  return instr;
}

Instr instr_qk(const QkFields& f) {
  Instr instr;
  instr.word[0] = kOpQk;
  instr.word[3] = f.q_addr & 0x1fffff;
  instr.word[4] = f.s_addr & 0x1fffff;
  instr.word[5] = f.k_addr & 0x1fffff;
  instr.word[6] = f.dh & 0xffff;
  instr.word[7] = (f.qk_pitch & 0xffff) | (f.s_pitch << 16);
  instr.word[8] = static_cast<uint32_t>(f.factor);
  instr.word[9] = f.shift & 0x3f;
  instr.word[11] = f.rows & 0x3ff;
  return instr;
}

Instr instr_av(const AvFields& f) {
  Instr instr;
  instr.word[0] = kOpAv;
  instr.word[3] = f.p_addr & 0x1fffff;
  instr.word[4] = f.o_addr & 0x1fffff;
  instr.word[5] = f.v_addr & 0x1fffff;
  instr.word[6] = f.dh & 0xffff;
  instr.word[7] = (f.p_pitch & 0xffff) | (f.vo_pitch << 16);
  instr.word[8] = static_cast<uint32_t>(f.factor);
  instr.word[9] = f.shift & 0x3f;
  instr.word[11] = f.rows & 0x3ff;
  return instr;
}

Instr instr_softmax(uint32_t s_addr, uint32_t p_addr, unsigned s_pitch, unsigned p_pitch, unsigned rows) {
  Instr instr;
  instr.word[0] = kOpSoftmax;
  instr.word[3] = s_addr & 0x1fffff;
  instr.word[4] = p_addr & 0x1fffff;
  instr.word[7] = (s_pitch & 0xffff) | (p_pitch << 16);
  instr.word[11] = rows & 0x3ff;
  return instr;
}

Instr instr_layernorm(const LayernormFields& f) {
  Instr instr;
  instr.word[0] = kOpLayernorm;
  instr.word[3] = f.src & 0x1fffff;
  instr.word[4] = f.dst & 0x1fffff;
  instr.word[5] = f.gamma & 0x3fff;
  instr.word[6] = f.beta & 0x3fff;
  instr.word[7] = (f.src_pitch & 0xffff) | (f.dst_pitch << 16);
  instr.word[9] = f.shift & 0x3f;
  instr.word[11] = f.rows & 0x3ff;
  return instr;
}

GemmFields decode_gemm(const Instr& instr) {
  GemmFields f;
  const auto& w = instr.word;
  f.gelu = (w[0] >> 8) & 1;
  f.residual = (w[0] >> 9) & 1;
  f.weight_addr = w[1] | (static_cast<uint64_t>(w[2] & 0xff) << 32);
  f.weight_tag = static_cast<uint16_t>(w[2] >> 16);
  f.x_addr = w[3] & 0x1fffff;
  f.y_addr = w[4] & 0x1fffff;
  f.res_addr = w[5] & 0x1fffff;
  f.k = w[6] & 0xffff;
  f.n = w[6] >> 16;
  f.x_pitch = w[7] & 0xffff;
  f.y_pitch = w[7] >> 16;
  f.factor = static_cast<int32_t>(w[8]);
  f.shift = w[9] & 0x3f;
  f.res_shift = (w[9] >> 8) & 0x3f;
  f.res_scale = static_cast<uint8_t>(w[9] >> 16);
  f.blocks_per_stage = w[10] & 0xff;
  f.rows = w[11] & 0x3ff;
  return f;
}

std::array<uint32_t, 8> Descriptor::words() const {
  std::array<uint32_t, 8> w{};
  w[0] = tag;
  w[1] = static_cast<uint32_t>(prog);
  w[2] = (static_cast<uint32_t>(prog >> 32) & 0xff) | (prog_len << 16);
  w[3] = static_cast<uint32_t>(mask);
  w[4] = static_cast<uint32_t>(mask >> 32) & 0xff;
  w[5] = (seq & 0x3ff) | ((heads & 0x1f) << 16);
  w[6] = (hidden & 0x7ff) | ((ffn & 0x1fff) << 16);
  w[7] = 0;
  return w;
}

unsigned weight_payload_bytes(const Build& build, unsigned k) {
  return k * build.num_pe / 2 + 4 * build.num_pe;
}

std::vector<uint8_t> encode_weights(const Build& build, const std::vector<int8_t>& w,
                                    const std::vector<int32_t>& bias, unsigned k, unsigned n,
                                    uint16_t weight_tag) {
  unsigned payload = weight_payload_bytes(build, k);
  unsigned blocks = n / build.num_pe;
  unsigned tile_bytes = build.num_pe * build.pe_mults / 2;
  std::vector<uint8_t> out;

  for (unsigned b = 0; b < blocks; ++b) {
    std::vector<uint8_t> body(payload, 0);
    for (unsigned c = 0; c < k / build.pe_mults; ++c) {
      for (unsigned p = 0; p < build.num_pe; ++p) {
        for (unsigned m = 0; m < build.pe_mults; ++m) {
          unsigned i = p * build.pe_mults + m;
          uint8_t nibble = static_cast<uint8_t>(w[(c * build.pe_mults + m) * n + b * build.num_pe + p]) & 0xf;
          body[c * tile_bytes + i / 2] |= (i % 2) ? nibble << 4 : nibble;
        }
      }
    }
    for (unsigned p = 0; p < build.num_pe; ++p) {
      uint32_t value = static_cast<uint32_t>(bias[b * build.num_pe + p]);
      for (unsigned i = 0; i < 4; ++i) {
        body[k * build.num_pe / 2 + 4 * p + i] = static_cast<uint8_t>(value >> (8 * i));
      }
    }

    uint8_t header[32] = {};
    uint32_t tag = (static_cast<uint32_t>(weight_tag) << 16) | (b & 0xffff);
    uint32_t crc = crc32_of(body.data(), body.size());
    for (unsigned i = 0; i < 4; ++i) {
      header[i] = static_cast<uint8_t>(payload >> (8 * i));
      header[4 + i] = static_cast<uint8_t>(tag >> (8 * i));
      header[8 + i] = static_cast<uint8_t>(crc >> (8 * i));
    }
    out.insert(out.end(), header, header + 32);
    out.insert(out.end(), body.begin(), body.end());
  }
  return out;
}

void write_instr(Memory& memory, uint64_t address, const Instr& instr) {
  for (unsigned i = 0; i < 16; ++i) memory.write32(address + 4 * i, instr.word[i]);
}

Instr read_instr(const Memory& memory, uint64_t address) {
  Instr instr;
  for (unsigned i = 0; i < 16; ++i) instr.word[i] = memory.read32(address + 4 * i);
  return instr;
}

}  // namespace smn
