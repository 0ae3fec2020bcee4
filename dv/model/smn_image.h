#ifndef SMN_IMAGE_H
#define SMN_IMAGE_H

#include <array>
#include <cstdint>
#include <vector>

#include "smn_memory.h"

namespace smn {

struct Build {
  unsigned num_pe = 32;
  unsigned pe_mults = 32;
  unsigned spad_depth = 2048;
};

// opcodes
constexpr uint8_t kOpLoad = 0x01;
constexpr uint8_t kOpStore = 0x02;
constexpr uint8_t kOpLoadParam = 0x03;
constexpr uint8_t kOpGemm = 0x10;
constexpr uint8_t kOpQk = 0x11;
constexpr uint8_t kOpAv = 0x12;
constexpr uint8_t kOpSoftmax = 0x20;
constexpr uint8_t kOpLayernorm = 0x21;
constexpr uint8_t kOpBoundary = 0x30;
constexpr uint8_t kOpEnd = 0x3f;

// statuses
constexpr uint8_t kStatusOk = 0x01;
constexpr uint8_t kStatusFailed = 0x02;
constexpr uint8_t kStatusRejected = 0x03;
constexpr uint8_t kStatusAborted = 0x04;
constexpr uint8_t kStatusEngineFault = 0x05;
constexpr uint8_t kStatusEngineReset = 0x06;

// event codes
constexpr uint8_t kEvEccSingle = 0x01;
constexpr uint8_t kEvSaturation = 0x02;
constexpr uint8_t kEvScrubDouble = 0x10;
constexpr uint8_t kEvEccDouble = 0x20;
constexpr uint8_t kEvPsumParity = 0x21;
constexpr uint8_t kEvCrcMismatch = 0x22;
constexpr uint8_t kEvTagMismatch = 0x23;
constexpr uint8_t kEvRdSlverr = 0x24;
constexpr uint8_t kEvRdDecerr = 0x25;
constexpr uint8_t kEvWrSlverr = 0x26;
constexpr uint8_t kEvWrDecerr = 0x27;
constexpr uint8_t kEvWatchdog = 0x28;
constexpr uint8_t kEvBadDesc = 0x30;
constexpr uint8_t kEvBadInstr = 0x31;
constexpr uint8_t kEvNoFit = 0x32;
constexpr uint8_t kEvMaskEmpty = 0x33;
constexpr uint8_t kEvNotBuilt = 0x34;
constexpr uint8_t kEvAxiTimeout = 0x40;
constexpr uint8_t kEvRecordErr = 0x41;
constexpr uint8_t kEvResetFault = 0x42;

// units
constexpr uint8_t kUnitRegs = 0;
constexpr uint8_t kUnitCmdq = 1;
constexpr uint8_t kUnitCmdproc = 2;
constexpr uint8_t kUnitDma = 3;
constexpr uint8_t kUnitSpad = 4;
constexpr uint8_t kUnitArray = 5;
constexpr uint8_t kUnitAccum = 6;
constexpr uint8_t kUnitRequant = 7;
constexpr uint8_t kUnitSoftmax = 8;
constexpr uint8_t kUnitLayernorm = 9;
constexpr uint8_t kUnitErrmgr = 10;
constexpr uint8_t kUnitScrubber = 11;

// scratchpad map
constexpr uint32_t kSpadActBase = 0x40000;
constexpr uint32_t kSpadActEnd = 0x100000;
constexpr uint32_t kSpadParamBase = 0x100000;
constexpr uint32_t kParamBytes = 16384;
constexpr uint32_t kParamGelu = 0x000;
constexpr uint32_t kParamExp = 0x100;
constexpr uint32_t kParamFree = 0x200;

constexpr unsigned kSlotBytes = 64;
constexpr unsigned kRecordOffset = 32;
constexpr unsigned kInstrBytes = 64;

inline uint8_t class_of(uint8_t code) { return (code >> 4) & 7; }

struct Instr {
  std::array<uint32_t, 16> word{};
};

Instr instr_load(uint64_t mem, uint32_t spad, unsigned row_bytes, unsigned rows, uint32_t mem_stride,
                 uint32_t spad_stride);
Instr instr_store(uint64_t mem, uint32_t spad, unsigned row_bytes, unsigned rows, uint32_t mem_stride,
                  uint32_t spad_stride);
Instr instr_load_param(uint64_t mem, uint32_t offset, unsigned bytes);
Instr instr_boundary();
Instr instr_end();

struct GemmFields {
  bool gelu = false;
  bool residual = false;
  uint64_t weight_addr = 0;
  uint16_t weight_tag = 0;
  uint32_t x_addr = 0;
  uint32_t y_addr = 0;
  uint32_t res_addr = 0;
  unsigned k = 0;
  unsigned n = 0;
  unsigned x_pitch = 0;
  unsigned y_pitch = 0;
  int32_t factor = 0;
  unsigned shift = 0;
  unsigned res_shift = 0;
  uint8_t res_scale = 0;
  unsigned blocks_per_stage = 1;
  unsigned rows = 0;  // 0 selects L
};

Instr instr_gemm(const GemmFields& fields);
GemmFields decode_gemm(const Instr& instr);

// QK: S = Q K^T of one head; AV: O = P V of one head
struct QkFields {
  uint32_t q_addr = 0;
  uint32_t s_addr = 0;
  uint32_t k_addr = 0;
  unsigned dh = 0;
  unsigned qk_pitch = 0;
  unsigned s_pitch = 0;
  int32_t factor = 0;
  unsigned shift = 0;
  unsigned rows = 0;
};

struct AvFields {
  uint32_t p_addr = 0;
  uint32_t o_addr = 0;
  uint32_t v_addr = 0;
  unsigned dh = 0;
  unsigned p_pitch = 0;
  unsigned vo_pitch = 0;
  int32_t factor = 0;
  unsigned shift = 0;
  unsigned rows = 0;
};

struct LayernormFields {
  uint32_t src = 0;
  uint32_t dst = 0;
  uint32_t gamma = 0;
  uint32_t beta = 0;
  unsigned src_pitch = 0;
  unsigned dst_pitch = 0;
  unsigned shift = 0;
  unsigned rows = 0;
};

Instr instr_qk(const QkFields& fields);
Instr instr_av(const AvFields& fields);
Instr instr_softmax(uint32_t s_addr, uint32_t p_addr, unsigned s_pitch, unsigned p_pitch, unsigned rows = 0);
Instr instr_layernorm(const LayernormFields& fields);

struct Descriptor {
  uint32_t tag = 0;
  uint64_t prog = 0;
  unsigned prog_len = 0;
  uint64_t mask = 0;
  unsigned seq = 8;
  unsigned heads = 1;
  unsigned hidden = 64;
  unsigned ffn = 32;
  std::array<uint32_t, 8> words() const;
};

// weight blocks of a GEMM: w is K x N row-major with values -8..7, bias has N entries
std::vector<uint8_t> encode_weights(const Build& build, const std::vector<int8_t>& w,
                                    const std::vector<int32_t>& bias, unsigned k, unsigned n,
                                    uint16_t weight_tag);
unsigned weight_payload_bytes(const Build& build, unsigned k);

void write_instr(Memory& memory, uint64_t address, const Instr& instr);
Instr read_instr(const Memory& memory, uint64_t address);

}  // namespace smn

#endif
