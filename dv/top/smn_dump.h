#ifndef SMN_DUMP_H
#define SMN_DUMP_H

#include <cstdio>
#include <string>
#include <vector>

#include "smn_jobs.h"

namespace smn {

template <class T>
void dump_array(FILE* file, const char* name, const std::vector<T>& values) {
  std::fprintf(file, "%s", name);
  for (const T& value : values) std::fprintf(file, " %lld", static_cast<long long>(value));
  std::fprintf(file, "\n");
}

// one GEMM's operands and the output under test, for dv/scripts/check_gemm.py
inline bool dump_gemm(const std::string& path, const GemmCase& c, const std::vector<uint8_t>& gelu,
                      const std::vector<int8_t>& y) {
  FILE* file = std::fopen(path.c_str(), "w");
  if (!file) return false;
  std::fprintf(file, "shape %u %u %u\n", c.seq, c.k, c.n);
  std::fprintf(file, "requant %d %u %d %d %u %u\n", c.factor, c.shift, c.gelu ? 1 : 0, c.residual ? 1 : 0,
               c.res_scale, c.res_shift);
  dump_array(file, "x", c.x);
  dump_array(file, "w", c.w);
  dump_array(file, "bias", c.bias);
  dump_array(file, "residual", c.res);
  std::vector<int> table(gelu.begin(), gelu.end());
  for (auto& value : table) value = static_cast<int8_t>(value);
  dump_array(file, "gelu", table);
  dump_array(file, "y", y);
  return std::fclose(file) == 0;
}

}  // namespace smn

#endif
