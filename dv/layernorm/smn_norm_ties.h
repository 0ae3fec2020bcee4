#ifndef SMN_NORM_TIES_H
#define SMN_NORM_TIES_H

#include <algorithm>
#include <cstdint>
#include <vector>

#include "../common/smn_tb.h"
#include "../model/smn_arith.h"

namespace smn {

// Rows whose product z_k * gamma_k falls exactly half way after the shift.
// A row of H = 2^h values c + a * s_k, with a = 2^j and 2^m entries of s_k
// at +1 or -1 in equal numbers and the rest 0, has V = 2^(h+m) * a^2. For
// h + m even, r is then an exact power of two and z_k = s_k * 2^(31 + e)
// with e = (h - m) / 2. A gamma with 2^(t - e) as its lowest set bit makes
// the product a tie for a shift of 32 + t, of magnitude below 64.
struct TieStep {
  unsigned hidden = 64;
  unsigned spread = 0;  // e
  unsigned shift = 32;
};

inline unsigned log2_exact(unsigned value) {
  unsigned bits = 0;
  while ((1u << bits) < value) ++bits;
  return bits;
}

inline bool tie_step_possible(const TieStep& step) {
  unsigned h = log2_exact(step.hidden);
  return (1u << h) == step.hidden && h >= 2 * step.spread + 1 && step.shift >= 32 + step.spread && step.shift <= 39;
}

inline std::vector<int8_t> tie_row(Random& random, const TieStep& step) {
  unsigned h = log2_exact(step.hidden);
  unsigned nonzero = 1u << (h - 2 * step.spread);
  int a = 1 << random.below(7);
  int c = -128 + a + static_cast<int>(random.below(static_cast<uint32_t>(256 - 2 * a)));
  std::vector<int> signs(step.hidden, 0);
  for (unsigned k = 0; k < nonzero; ++k) signs[k] = k % 2 ? -1 : 1;
  for (unsigned k = step.hidden - 1; k > 0; --k) std::swap(signs[k], signs[random.below(k + 1)]);
  std::vector<int8_t> x(step.hidden);
  for (unsigned k = 0; k < step.hidden; ++k) x[k] = static_cast<int8_t>(c + a * signs[k]);
  return x;
}

// Three in four elements get the gamma of a tie, the rest any value.
inline std::vector<int8_t> tie_gamma(Random& random, const TieStep& step) {
  unsigned t = step.shift - 32 - step.spread;
  std::vector<int8_t> gamma(step.hidden);
  for (auto& value : gamma) {
    if (!random.chance(75)) {
      value = static_cast<int8_t>(random.next());
    } else if (t == 7) {
      value = -128;
    } else {
      int odd_max = 127 >> t;
      int odd = 1 + 2 * static_cast<int>(random.below(static_cast<uint32_t>((odd_max + 1) / 2)));
      value = static_cast<int8_t>((random.chance(50) ? -odd : odd) * (1 << t));
    }
  }
  return gamma;
}

// beta keeps a tie's output inside the int8 range, so its rounding shows
inline std::vector<int8_t> tie_beta(Random& random, unsigned hidden) {
  std::vector<int8_t> beta(hidden);
  for (auto& value : beta) value = static_cast<int8_t>(static_cast<int>(random.below(121)) - 60);
  return beta;
}

// Elements whose product is a negative tie and whose output would change
// if the tie were rounded up instead of away from zero, by position.
inline std::vector<unsigned> negative_ties(const std::vector<int8_t>& x, const std::vector<int8_t>& gamma,
                                           const std::vector<int8_t>& beta, unsigned shift) {
  std::vector<unsigned> positions;
  if (shift == 0) return positions;
  std::vector<int128> z = layernorm_centred(x);
  int128 half = static_cast<int128>(1) << (shift - 1);
  int128 mask = (static_cast<int128>(1) << shift) - 1;
  for (size_t k = 0; k < x.size(); ++k) {
    int128 product = z[k] * gamma[k];
    if (product >= 0 || (product & mask) != half) continue;
    int128 away = -((-product + half) >> shift);
    int128 up = (product + half) >> shift;
    if (sat8(away + beta[k]) != sat8(up + beta[k])) positions.push_back(static_cast<unsigned>(k));
  }
  return positions;
}

}  // namespace smn

#endif
