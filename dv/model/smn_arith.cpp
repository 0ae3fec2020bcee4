#include "smn_arith.h"

#include <zlib.h>

#include <algorithm>

namespace smn {

int128 rhaz(int128 value, unsigned shift) {
  if (shift == 0) return value;
  int128 half = static_cast<int128>(1) << (shift - 1);
  if (value >= 0) return (value + half) >> shift;
  return -((-value + half) >> shift);
}

int64_t sat32(int64_t value) {
  return std::min<int64_t>(INT32_MAX, std::max<int64_t>(INT32_MIN, value));
}

int64_t sat8(int128 value) {
  if (value > 127) return 127;
  if (value < -128) return -128;
  return static_cast<int64_t>(value);
}

RequantResult requantize(int32_t acc, int32_t bias, int8_t residual, const RequantParams& params,
                         const uint8_t* gelu_table) {
  int64_t sum = static_cast<int64_t>(acc) + bias;
  int64_t clipped = sat32(sum);
  bool saturated = clipped != sum;

  int128 q = rhaz(static_cast<int128>(clipped) * params.factor, params.shift);
  if (params.residual) {
    q += rhaz(static_cast<int128>(residual) * params.res_scale, params.res_shift);
  }

  int64_t y = sat8(q);
  if (static_cast<int128>(y) != q) saturated = true;

  if (params.gelu) y = static_cast<int8_t>(gelu_table[static_cast<uint8_t>(y)]);
  return {static_cast<int8_t>(y), saturated};
}

int32_t split_product(int32_t stream, int8_t stationary) {
  int32_t low = stationary & 0xf;
  int32_t high = stationary >> 4;
  int32_t tree_a = stream * low;
  int32_t tree_b = stream * high;
  return tree_a + tree_b * 16;
}

uint32_t crc32_of(const uint8_t* data, size_t bytes) {
  return static_cast<uint32_t>(crc32(crc32(0L, Z_NULL, 0), data, static_cast<uInt>(bytes)));
}

std::vector<uint8_t> softmax_row(const std::vector<int8_t>& scores, const std::vector<bool>& valid,
                                 const uint8_t* exp_table) {
  size_t length = scores.size();
  int max_score = -128;
  for (size_t j = 0; j < length; ++j) {
    int x = valid[j] ? scores[j] : -128;
    max_score = std::max(max_score, x);
  }

  std::vector<uint32_t> e(length, 0);
  uint32_t sum = 0;
  for (size_t j = 0; j < length; ++j) {
    if (!valid[j]) continue;
    e[j] = exp_table[max_score - scores[j]];
    sum += e[j];
  }
  sum &= 0x1ffff;

  uint64_t recip = sum ? (1ull << 24) / sum : 0;
  std::vector<uint8_t> p(length);
  for (size_t j = 0; j < length; ++j) {
    uint64_t value = (e[j] * recip + (1ull << 15)) >> 16;
    p[j] = static_cast<uint8_t>(std::min<uint64_t>(255, value));
  }
  return p;
}

uint64_t layernorm_rsqrt(uint64_t v) {
  if (v == 0) return 0;
  const int128 limit = static_cast<int128>(1) << 62;
  uint64_t low = 0;
  uint64_t high = 1ull << 32;
  while (high - low > 1) {
    uint64_t mid = low + (high - low) / 2;
    if (static_cast<int128>(mid) * mid * v <= limit) {
      low = mid;
    } else {
      high = mid;
    }
  }
  return low;
}

std::vector<int128> layernorm_centred(const std::vector<int8_t>& x) {
  int64_t h = static_cast<int64_t>(x.size());
  int64_t s1 = 0;
  int64_t s2 = 0;
  for (int8_t value : x) {
    s1 += value;
    s2 += static_cast<int64_t>(value) * value;
  }

  int64_t variance = h * s2 - s1 * s1;
  uint64_t r = layernorm_rsqrt(static_cast<uint64_t>(variance));

  std::vector<int128> z(x.size());
  for (size_t k = 0; k < x.size(); ++k) z[k] = static_cast<int128>(h * x[k] - s1) * static_cast<int128>(r);
  return z;
}

std::vector<int8_t> layernorm_row(const std::vector<int8_t>& x, const std::vector<int8_t>& gamma,
                                  const std::vector<int8_t>& beta, unsigned shift) {
  std::vector<int128> z = layernorm_centred(x);
  std::vector<int8_t> y(x.size());
  for (size_t k = 0; k < x.size(); ++k) {
    int128 scaled = rhaz(z[k] * gamma[k], shift) + beta[k];
    y[k] = static_cast<int8_t>(sat8(scaled));
  }
  return y;
}

}  // namespace smn
