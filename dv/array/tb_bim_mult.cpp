#include <memory>

#include "Vsmn_bim_mult.h"
#include "smn_tb.h"

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vsmn_bim_mult>(context.get());
  smn::Report report(context.get(), "array_bim_mult");

  for (int a_signed = 0; a_signed < 2; ++a_signed)
    for (int w_signed = 0; w_signed < 2; ++w_signed)
      for (int a = 0; a < 256; ++a)
        for (int w = 0; w < 16; ++w) {
          dut->a = a;
          dut->a_signed = a_signed;
          dut->w = w;
          dut->w_signed = w_signed;
          dut->eval();
          int a_value = a_signed && a >= 128 ? a - 256 : a;
          int w_value = w_signed && w >= 8 ? w - 16 : w;
          int want = a_value * w_value;
          int got = dut->product >= 4096 ? int(dut->product) - 8192 : int(dut->product);
          if (!report.check(got == want, "%d x %d (signed %d, %d) gave %d, expected %d", a_value, w_value, a_signed,
                            w_signed, got, want))
            return report.finish();
        }
  dut->final();
  return report.finish();
}
