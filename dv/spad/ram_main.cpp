#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "Vsmn_ram_tb.h"
#include "ram_hook.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

const char* kTest = "spad_ram";

struct Word {
  uint64_t low = 0;
  uint64_t high = 0;
  bool known = false;
  bool operator==(const Word& other) const {
    return low == other.low && high == other.high;
  }
};

template <typename Wide>
void put_bits(Wide& port, int words, const uint32_t* value) {
  for (int index = 0; index < words; ++index) port[index] = value[index];
}

Word get72(const VlWide<3>& port) {
  Word word;
  word.low = port[0] | (static_cast<uint64_t>(port[1]) << 32);
  word.high = port[2] & 0xff;
  return word;
}

[[noreturn]] void fail(const std::string& reason) {
  std::printf("FAIL %s: %s\n", kTest, reason.c_str());
  std::exit(1);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  auto top = std::make_unique<Vsmn_ram_tb>(context.get());

  uint32_t seed = 1;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (*arg) seed = std::stoul(std::string(arg).substr(6));
  }
  std::mt19937_64 rng(seed);

  top->clk = 0;
  top->sp_ce = 0;
  top->rf_rd_en = 0;
  top->rf_wr_en = 0;
  top->eval();

  auto tick = [&]() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  };

  // fill every macro from a known seed and mirror it
  const std::string root = "TOP.smn_ram_tb";
  std::vector<Word> deep(4096), bank(2048), shortm(256);
  std::vector<uint32_t> flop(64, 0);
  std::vector<bool> flop_known(64, false);
  int fill_seed = static_cast<int>(seed * 7919u + 17u);
  auto fill_sp = [&](const std::string& wrapper, int rows,
                     std::vector<Word>& mirror) {
    for (int row = 0; row < rows; ++row) {
      for (int col = 0; col < 2; ++col) {
        int macro_seed = fill_seed++;
        if (!ram_hook::fill_sram(ram_hook::scope_of(wrapper, row, col),
                                 macro_seed))
          fail("no scope " + ram_hook::scope_of(wrapper, row, col));
        auto pattern = ram_hook::fill_pattern(macro_seed, ram_hook::kSramWords,
                                              ram_hook::kSramBits);
        for (int word = 0; word < ram_hook::kSramWords; ++word) {
          int index = row * ram_hook::kSramWords + word;
          if (index >= static_cast<int>(mirror.size())) break;
          Word& entry = mirror[index];
          entry.known = true;
          if (col == 0) {
            entry.low = (entry.low & ~((1ull << 39) - 1)) | pattern[word];
          } else {
            uint64_t upper = pattern[word] & ((1ull << 33) - 1);
            entry.low = (entry.low & ((1ull << 39) - 1)) | (upper << 39);
            entry.high = upper >> 25;
          }
        }
      }
    }
  };
  fill_sp(root + ".u_sp_deep", 2, deep);
  fill_sp(root + ".u_sp_bank", 1, bank);
  fill_sp(root + ".u_sp_short", 1, shortm);

  const int kRfCols = 5;
  std::vector<std::vector<uint32_t>> rf_wide(64, std::vector<uint32_t>(9));
  std::vector<std::vector<uint32_t>> rf_deep(128, std::vector<uint32_t>(9));
  std::vector<uint16_t> rf_flop(16, 0);
  std::vector<bool> rf_flop_known(16, false);
  auto fill_rf = [&](const std::string& wrapper, int rows,
                     std::vector<std::vector<uint32_t>>& mirror) {
    for (int row = 0; row < rows; ++row) {
      for (int col = 0; col < kRfCols; ++col) {
        int macro_seed = fill_seed++;
        if (!ram_hook::fill_rf(ram_hook::scope_of(wrapper, row, col),
                               macro_seed))
          fail("no scope " + ram_hook::scope_of(wrapper, row, col));
        auto pattern = ram_hook::fill_pattern(macro_seed, ram_hook::kRfWords,
                                              ram_hook::kRfBits);
        for (int word = 0; word < ram_hook::kRfWords; ++word) {
          auto& entry = mirror[row * ram_hook::kRfWords + word];
          if (2 * col < 9) entry[2 * col] = static_cast<uint32_t>(pattern[word]);
          if (2 * col + 1 < 9)
            entry[2 * col + 1] = static_cast<uint32_t>(pattern[word] >> 32);
        }
        if (col == kRfCols - 1) {
          for (auto& entry : mirror) entry[8] &= 0xff;
        }
      }
    }
  };
  fill_rf(root + ".u_rf_wide", 1, rf_wide);
  fill_rf(root + ".u_rf_deep", 2, rf_deep);

  uint64_t checks = 0;

  // random traffic with collisions on the 1r1w arrays
  const int kCycles = 40000;
  for (int cycle = 0; cycle < kCycles; ++cycle) {
    bool sp_ce = rng() % 4 != 0;
    bool sp_we = rng() % 2;
    uint32_t sp_addr = rng() % 4096;
    if (rng() % 2) sp_addr %= 256;
    Word sp_data;
    sp_data.low = rng();
    sp_data.high = rng() & 0xff;
    uint32_t sp_words[3] = {static_cast<uint32_t>(sp_data.low),
                            static_cast<uint32_t>(sp_data.low >> 32),
                            static_cast<uint32_t>(sp_data.high)};
    top->sp_ce = sp_ce;
    top->sp_we = sp_we;
    top->sp_addr = sp_addr;
    put_bits(top->sp_wdata, 3, sp_words);

    bool rd_en = rng() % 3 != 0;
    bool wr_en = rng() % 3 != 0;
    uint32_t rd_addr = rng() % 128;
    uint32_t wr_addr = rng() % 4 == 0 ? rd_addr : rng() % 128;
    if (rng() % 2) {
      rd_addr %= 16;
      wr_addr %= 16;
    }
    uint32_t rf_words[9];
    for (auto& value : rf_words) value = static_cast<uint32_t>(rng());
    rf_words[8] &= 0xff;
    top->rf_rd_en = rd_en;
    top->rf_rd_addr = rd_addr;
    top->rf_wr_en = wr_en;
    top->rf_wr_addr = wr_addr;
    put_bits(top->rf_wr_data, 9, rf_words);

    // expected read data, taken before this cycle's writes land
    Word expect_deep = deep[sp_addr];
    Word expect_bank = sp_addr < 2048 ? bank[sp_addr] : Word();
    Word expect_short = sp_addr < 256 ? shortm[sp_addr] : Word();
    bool flop_read_known = sp_addr < 64 && flop_known[sp_addr];
    uint32_t expect_flop = sp_addr < 64 ? flop[sp_addr] : 0;
    std::vector<uint32_t> expect_wide = rd_addr < 64 ? rf_wide[rd_addr]
                                                     : std::vector<uint32_t>();
    std::vector<uint32_t> expect_rf_deep = rf_deep[rd_addr];
    bool rf_flop_read_known = rd_addr < 16 && rf_flop_known[rd_addr];
    uint16_t expect_rf_flop = rd_addr < 16 ? rf_flop[rd_addr] : 0;

    tick();

    if (sp_ce && !sp_we) {
      if (!(get72(top->sp_rdata_deep) == expect_deep))
        fail("deep sp read mismatch at " + std::to_string(sp_addr));
      ++checks;
      if (sp_addr < 2048) {
        if (!(get72(top->sp_rdata_bank) == expect_bank))
          fail("bank sp read mismatch at " + std::to_string(sp_addr));
        ++checks;
      }
      if (sp_addr < 256) {
        if (!(get72(top->sp_rdata_short) == expect_short))
          fail("short sp read mismatch at " + std::to_string(sp_addr));
        ++checks;
      }
      if (flop_read_known) {
        if (top->sp_rdata_flop != expect_flop)
          fail("flop sp read mismatch at " + std::to_string(sp_addr));
        ++checks;
      }
    }
    if (sp_ce && sp_we) {
      deep[sp_addr] = sp_data;
      if (sp_addr < 2048) bank[sp_addr] = sp_data;
      if (sp_addr < 256) shortm[sp_addr] = sp_data;
      if (sp_addr < 64) {
        flop[sp_addr] = static_cast<uint32_t>(sp_data.low & 0xffff);
        flop_known[sp_addr] = true;
      }
    }
    if (rd_en) {
      for (int index = 0; index < 9; ++index) {
        if (rd_addr < 64 && top->rf_rd_data_wide[index] != expect_wide[index])
          fail("wide 1r1w read mismatch at " + std::to_string(rd_addr));
        if (top->rf_rd_data_deep[index] != expect_rf_deep[index])
          fail("deep 1r1w read mismatch at " + std::to_string(rd_addr));
      }
      checks += rd_addr < 64 ? 2 : 1;
      if (rf_flop_read_known) {
        if (top->rf_rd_data_flop != expect_rf_flop)
          fail("flop 1r1w read mismatch at " + std::to_string(rd_addr));
        ++checks;
      }
    }
    if (wr_en) {
      std::vector<uint32_t> value(rf_words, rf_words + 9);
      if (wr_addr < 64) rf_wide[wr_addr] = value;
      rf_deep[wr_addr] = value;
      if (wr_addr < 16) {
        rf_flop[wr_addr] = static_cast<uint16_t>(rf_words[0] & 0xffff);
        rf_flop_known[wr_addr] = true;
      }
    }
  }

  // bit-flip hook: flip, read back through the port and the peek
  top->rf_rd_en = 0;
  top->rf_wr_en = 0;
  top->sp_we = 0;
  for (int trial = 0; trial < 200; ++trial) {
    int word = rng() % 2048;
    int bit_index = rng() % 72;
    int col = bit_index < 39 ? 0 : 1;
    int macro_bit = bit_index - 39 * col;
    std::string name = ram_hook::scope_of(root + ".u_sp_bank", 0, col);
    if (!ram_hook::flip_sram(name, word, macro_bit)) fail("no scope " + name);
    Word& entry = bank[word];
    if (bit_index < 64)
      entry.low ^= 1ull << bit_index;
    else
      entry.high ^= 1ull << (bit_index - 64);
    uint64_t raw = 0;
    ram_hook::peek_sram(name, word, &raw);
    uint64_t expect_raw = col == 0 ? entry.low & ((1ull << 39) - 1)
                                   : ((entry.low >> 39) | (entry.high << 25));
    if (col == 1) raw &= (1ull << 33) - 1;
    if (raw != expect_raw)
      fail("peek after flip differs at " + std::to_string(word) + " col " +
           std::to_string(col) + " raw " + std::to_string(raw) + " expected " +
           std::to_string(expect_raw));
    top->sp_ce = 1;
    top->sp_addr = word;
    tick();
    if (!(get72(top->sp_rdata_bank) == entry))
      fail("port read after flip differs at " + std::to_string(word));
    checks += 2;
  }
  for (int trial = 0; trial < 200; ++trial) {
    int word = rng() % 128;
    int bit_index = rng() % 264;
    int row = word / 64;
    std::string name =
        ram_hook::scope_of(root + ".u_rf_deep", row, bit_index / 64);
    if (!ram_hook::flip_rf(name, word % 64, bit_index % 64))
      fail("no scope " + name);
    rf_deep[word][bit_index / 32] ^= 1u << (bit_index % 32);
    top->sp_ce = 0;
    top->rf_rd_en = 1;
    top->rf_rd_addr = word;
    tick();
    for (int index = 0; index < 9; ++index) {
      if (top->rf_rd_data_deep[index] != rf_deep[word][index])
        fail("1r1w read after flip differs at " + std::to_string(word));
    }
    ++checks;
  }

  top->final();
  if (context->gotError()) fail("the design reported an error");
  std::printf("checks %llu\n", static_cast<unsigned long long>(checks));
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  std::printf("PASS %s\n", kTest);
  return 0;
}
