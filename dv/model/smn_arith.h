#ifndef SMN_ARITH_H
#define SMN_ARITH_H

#include <cstddef>
#include <cstdint>
#include <vector>

namespace smn {

using int128 = __int128;

int128 rhaz(int128 value, unsigned shift);
int64_t sat32(int64_t value);
int64_t sat8(int128 value);

struct RequantParams {
  int32_t factor = 0;
  unsigned shift = 0;
  bool gelu = false;
  bool residual = false;
  uint8_t res_scale = 0;
  unsigned res_shift = 0;
};

struct RequantResult {
  int8_t value;
  bool saturated;
};

// gelu_table is the 256-byte GELU table of the parameter store
RequantResult requantize(int32_t acc, int32_t bias, int8_t residual, const RequantParams& params,
                         const uint8_t* gelu_table);

// the 8x8 product as the array forms it from a nibble split of the stationary byte
int32_t split_product(int32_t stream, int8_t stationary);

// zlib CRC-32 of a byte range
uint32_t crc32_of(const uint8_t* data, size_t bytes);

// one softmax row; exp_table is the 256-byte exponential table
std::vector<uint8_t> softmax_row(const std::vector<int8_t>& scores, const std::vector<bool>& valid,
                                 const uint8_t* exp_table);

// (H x_k - sum x) r of every element of a layer-norm row, before gamma
std::vector<int128> layernorm_centred(const std::vector<int8_t>& x);

// one layer-norm row
std::vector<int8_t> layernorm_row(const std::vector<int8_t>& x, const std::vector<int8_t>& gamma,
                                  const std::vector<int8_t>& beta, unsigned shift);

// largest r with r * r * v <= 2^62, zero for v == 0
uint64_t layernorm_rsqrt(uint64_t v);

}  // namespace smn

#endif
