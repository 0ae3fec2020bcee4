#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "../model/smn_arith.h"
#include "../spad/ram_hook.h"
#include "Vsmn_requant_tb.h"
#include "smn_tb.h"

#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

namespace {

using Dut = Vsmn_requant_tb;

constexpr int kPe = sizeof(Dut::ac_data) / 4;
constexpr int kRows = 64;
constexpr int kCellBits = 33;
constexpr int kMacroBits = 64;
constexpr int kMacroCols = (kPe * kCellBits + kMacroBits - 1) / kMacroBits;
constexpr int kReadLatency = 5;
constexpr int kSweepCycles = 64;
constexpr uint32_t kParamBit = 1u << 20;
constexpr uint32_t kResidualBase = 0x00000;
constexpr uint32_t kResidualTop = 0x80000;
constexpr uint32_t kOutputBase = 0x80000;
constexpr uint32_t kOutputTop = 0x100000;
constexpr int kMaxPitch = 1024;
constexpr uint8_t kEvPsumParity = 0x21;
constexpr uint8_t kUnitAccum = 6;

// reference arithmetic

int64_t ref_round(int64_t value, int shift) {
  if (shift == 0) return value;
  __int128 half = static_cast<__int128>(1) << (shift - 1);
  if (value >= 0) return static_cast<int64_t>((static_cast<__int128>(value) + half) >> shift);
  return -static_cast<int64_t>((-static_cast<__int128>(value) + half) >> shift);
}

struct Context {
  int bank = 0;
  uint32_t dst = 0;
  uint32_t pitch = 0;
  int rows = 1;
  int cols = 1;
  int32_t factor = 0;
  int shift = 0;
  bool gelu = false;
  bool gelu_load = false;
  bool residual = false;
  uint32_t res_addr = 0;
  int res_scale = 0;
  int res_shift = 0;
};

struct Element {
  int8_t value;
  bool saturated;
};

Element reference(int32_t acc, int32_t bias, int8_t residual, const Context& ctx,
                  const std::array<uint8_t, 256>& table) {
  int64_t sum = static_cast<int64_t>(acc) + bias;
  bool saturated = false;
  if (sum > INT32_MAX) {
    sum = INT32_MAX;
    saturated = true;
  } else if (sum < INT32_MIN) {
    sum = INT32_MIN;
    saturated = true;
  }
  int64_t product = sum * static_cast<int64_t>(ctx.factor);
  int64_t q = ref_round(product, ctx.shift);
  if (ctx.residual) q += ref_round(static_cast<int64_t>(residual) * ctx.res_scale, ctx.res_shift);
  int64_t y = q;
  if (y > 127) {
    y = 127;
    saturated = true;
  } else if (y < -128) {
    y = -128;
    saturated = true;
  }
  if (ctx.gelu) y = static_cast<int8_t>(table[static_cast<uint8_t>(y)]);
  return {static_cast<int8_t>(y), saturated};
}

// one expected scratchpad write
struct Write {
  int pass = 0;
  int row = 0;
  uint32_t addr = 0;
  uint64_t strb = 0;
  std::array<uint8_t, 64> data{};
};

struct Pass {
  int id = 0;
  Context ctx;
  int rows_streamed = 8;
  int chunks = 1;
  int chunk_gap = 0;
  std::vector<std::vector<uint32_t>> parts;
  std::vector<int32_t> bias;
  std::vector<int32_t> acc;
  std::array<uint8_t, 256> table{};
  std::vector<Write> writes;
  uint64_t sats = 0;
  bool tainted = false;
  bool poisoned = false;
  bool hold_context = false;
  bool early = false;
  bool full_seen = false;
  std::function<void()> on_full;
  std::function<void()> in_gap;
};

// pass styles
enum Style {
  kNormal,
  kTies,
  kTiesLarge,
  kSat32,
  kSat8,
  kResidual,
  kGelu,
  kClip,
  kShifted,
  kShiftZero,
  kMixed,
  kStyles
};

struct Row {
  uint64_t cycle;
  int pass;
  int bank;
  int row;
  bool first;
  bool end;
  int chunk;
};

struct Response {
  uint64_t cycle;
  uint32_t addr;
};

// acknowledgement of an accepted write, as the scratchpad gives it
struct Ack {
  uint64_t cycle;
  int pass;
};

enum BankState { kFree, kFilling, kFull };

// corners the reference saw among written elements
struct Coverage {
  uint64_t ties_positive = 0;
  uint64_t ties_negative = 0;
  uint64_t ties_large_shift = 0;
  uint64_t ties_shift_zero = 0;
  uint64_t sat32_high = 0;
  uint64_t sat32_low = 0;
  uint64_t sat8_high = 0;
  uint64_t sat8_low = 0;
  uint64_t residual = 0;
  uint64_t gelu = 0;
  uint64_t gelu_loads = 0;
  uint64_t clipped = 0;
  uint64_t shifted = 0;
};

class Harness {
 public:
  Harness(VerilatedContext* context, Dut* dut, smn::Report* report)
      : context_(context),
        dut_(dut),
        report_(report),
        bench_(context, dut, report, 4000000),
        rng_(report->seed() * 0x9e3779b97f4a7c15ull + 17),
        memory_(1u << 20),
        param_(16384),
        debug_(smn::plusarg_u64(context, "debug", 0)) {
    for (auto& byte : memory_) byte = static_cast<uint8_t>(rng_.next());
    for (auto& byte : param_) byte = static_cast<uint8_t>(rng_.next());
    clear_inputs();
  }

  smn::Random& rng() { return rng_; }
  uint64_t cycle() const { return bench_.cycle(); }
  bool running() const { return bench_.running() && report_->failures() < 20; }

  // reset

  void reset(unsigned cycles, bool access_after) {
    dut_->rst_n = 0;
    for (unsigned i = 0; i < cycles && running(); ++i) {
      step();
      flush(true);
    }
    dut_->rst_n = 1;
    reset_end_ = cycle();
    table_known_ = false;
    if (access_after) {
      // a context offered in the first cycle after reset must be taken
      admit(make_pass(kMixed, 0));
      context_first_ = true;
    }
    for (int i = 0; i < kSweepCycles + 2 && running(); ++i) step();
  }

  bool sweep_clean() {
    for (int bank = 0; bank < 2; ++bank) {
      for (int col = 0; col < kMacroCols; ++col) {
        std::string name = ram_hook::scope_of(bank_scope(bank), 0, col);
        for (int word = 0; word < kRows; ++word) {
          uint64_t value = 0;
          if (!ram_hook::peek_rf(name, word, &value)) {
            report_->fail("no scope %s", name.c_str());
            return false;
          }
          if (!report_->check(value == 0, "bank %d column block %d word %d holds 0x%" PRIx64
                                          " after the sweep", bank, col, word, value))
            return false;
        }
      }
    }
    return true;
  }

  void garble_banks(int seed) {
    for (int bank = 0; bank < 2; ++bank) {
      for (int col = 0; col < kMacroCols; ++col) {
        std::string name = ram_hook::scope_of(bank_scope(bank), 0, col);
        if (!ram_hook::fill_rf(name, seed + bank * 64 + col)) report_->fail("no scope %s", name.c_str());
      }
    }
  }

  // flips one bit of partial sum (row, column); bit 32 is the parity bit
  void flip(int bank, int row, int column, int bit) {
    int index = column * kCellBits + bit;
    std::string name = ram_hook::scope_of(bank_scope(bank), 0, index / kMacroBits);
    if (!ram_hook::flip_rf(name, row, index % kMacroBits)) report_->fail("no scope %s", name.c_str());
  }

  // traffic

  Pass* make_pass(Style style, int bank, int chunks = 0, int rows = 0) {
    auto pass = std::make_unique<Pass>();
    Pass* p = pass.get();
    p->id = static_cast<int>(passes_.size());
    passes_.push_back(std::move(pass));
    build(p, style, bank, chunks, rows);
    return p;
  }

  // hands a pass to the array and the command processor, its writes become expected
  void admit(Pass* p) {
    p->early = rng_.chance(context_early_);
    fill_.push_back(p->id);
    contexts_.push_back(p->id);
    open_.push_back(p->id);
    for (const Write& w : p->writes) expected_.push_back(w);
    sat_expected_ += p->sats;
    count(p);
  }

  // runs until every queued pass is done and both units are idle
  bool drain(uint64_t limit) {
    uint64_t start = cycle();
    while (running()) {
      bool quiet = fill_.empty() && contexts_.empty() && rows_.empty() && open_.empty() &&
                   dut_->accum_idle && dut_->requant_idle && responses_.empty();
      if (quiet) break;
      if (cycle() - start > limit) {
        report_->fail("traffic not done within %" PRIu64 " cycles (%zu passes open)", limit, open_.size());
        return false;
      }
      step();
    }
    for (int i = 0; i < 4 && running(); ++i) step();
    report_->check_eq(sat_seen_, sat_expected_, "saturation count");
    return running();
  }

  void run(unsigned cycles) {
    for (unsigned i = 0; i < cycles && running(); ++i) step();
  }

  // holds abort until both units report idle, as the error manager does
  void abort(unsigned minimum) {
    // an abort between the first and the last write of a pass hits a drain
    if (!expected_.empty() && last_write_.count(expected_.front().pass)) ++drain_aborts_;
    dut_->engine_abort = 1;
    unsigned held = 0;
    while (running()) {
      step();
      flush(false);
      ++held;
      if (held >= minimum && dut_->accum_idle && dut_->requant_idle) break;
      if (held > 1000) {
        report_->fail("units not idle within 1000 cycles of abort");
        break;
      }
    }
    dut_->engine_abort = 0;
    dut_->eval();
    report_->check(dut_->bank_free == 3, "bank_free 0x%x after abort", dut_->bank_free);
  }

  // settings
  void set_ready(unsigned read, unsigned write) {
    read_ready_ = read;
    write_ready_ = write;
  }
  // scratchpad of request buffers: ready stalls of up to stall_run cycles that
  // ignore valid, and read responses extra to extra + spread cycles late
  void set_buffered(unsigned stall_run, unsigned extra, unsigned spread) {
    stall_run_ = stall_run;
    read_extra_ = extra;
    read_spread_ = spread;
  }
  void set_context_early(unsigned percent) { context_early_ = percent; }
  void set_same_bank(unsigned percent) { same_bank_ = percent; }
  void set_ack_slow(unsigned percent) { ack_slow_ = percent; }

  // the next residual or table responses come back poisoned
  void poison(unsigned residual, unsigned table) {
    poison_residual_ = residual;
    poison_table_ = table;
  }
  unsigned poisoned() const { return poisoned_; }
  bool acks_pending() const { return !acks_.empty(); }
  size_t reads_pending() const { return responses_.size(); }
  unsigned acked(int pass) { return acked_[pass]; }
  unsigned written(int pass) { return written_[pass]; }

  // a pass that is expected never to complete
  void give_up(int pass) {
    open_.erase(std::remove(open_.begin(), open_.end(), pass), open_.end());
  }

  const std::vector<std::pair<uint64_t, uint32_t>>& events() const { return events_; }
  void clear_events() { events_.clear(); }
  unsigned writes_seen() const { return writes_seen_; }
  unsigned passes_done() const { return passes_done_; }
  unsigned drain_aborts() const { return drain_aborts_; }

  int next_bank(int previous) { return rng_.chance(same_bank_) ? previous : 1 - previous; }

  void poke_table(const std::array<uint8_t, 256>& table) {
    std::copy(table.begin(), table.end(), param_.begin());
  }

  void at(uint64_t when, std::function<void()> action) { actions_.emplace(when, std::move(action)); }

  // called at the start of every cycle until it returns true
  void watch(std::function<bool()> hook) { watch_ = std::move(hook); }

  // accumulate read in this cycle, of the row streamed in the previous one
  bool fill_read(int* bank, int* row) const {
    if (!streamed_ || streamed_at_ + 1 != cycle() || last_stream_.first) return false;
    if (!dut_->rst_n || dut_->engine_abort) return false;
    *bank = last_stream_.bank;
    *row = last_stream_.row;
    return true;
  }

  // drain read in this cycle
  bool drain_read(int* bank, int* row) const {
    if (!dut_->ps_rd_valid) return false;
    *bank = dut_->ps_rd_bank;
    *row = dut_->ps_rd_row;
    return true;
  }

 private:
  std::string bank_scope(int bank) const {
    return "TOP.smn_requant_tb.u_accum.g_bank[" + std::to_string(bank) + "].u_ram";
  }

  int32_t rand_range(int64_t low, int64_t high) {
    uint64_t span = static_cast<uint64_t>(high - low) + 1;
    return static_cast<int32_t>(low + static_cast<int64_t>(rng_.next() % span));
  }

  int32_t pick_factor(Style style) {
    switch (rng_.below(6)) {
      case 0:
        return static_cast<int32_t>(rng_.next());
      case 1: {
        int32_t odd = static_cast<int32_t>(rng_.below(8) * 2 + 1);
        int32_t value = odd << rng_.below(24);
        return rng_.chance(50) ? -value : value;
      }
      case 2:
        return rng_.chance(50) ? INT32_MIN : INT32_MAX;
      case 3:
        return style == kTies ? 1 : 0;
      default:
        return rand_range(-70000, 70000);
    }
  }

  // target sum for one element
  int64_t pick_sum(Style style, const Context& ctx) {
    int64_t magnitude = ctx.factor == 0 ? 1 : std::llabs(static_cast<int64_t>(ctx.factor));
    __int128 reach = (static_cast<__int128>(300) << ctx.shift) / magnitude;
    int64_t limit = reach > 0x7fe00000 ? 0x7fe00000 : std::max<int64_t>(1, static_cast<int64_t>(reach));
    unsigned kind = rng_.below(10);
    if (style == kTies || style == kTiesLarge || kind == 0) {
      // half-way products: factor 2^a * odd and sum 2^b * odd with a + b = shift - 1
      if (ctx.factor != 0 && ctx.shift > 0) {
        int a = __builtin_ctz(static_cast<uint32_t>(ctx.factor));
        int b = ctx.shift - 1 - a;
        if (b >= 0 && b <= 30) {
          int64_t reachable = (0x7fe00000ll >> b);
          int64_t odd_limit = std::min<int64_t>(255, reachable);
          if (odd_limit >= 1) {
            int64_t odd = (rng_.below(static_cast<uint32_t>((odd_limit + 1) / 2)) * 2) + 1;
            if (odd > odd_limit) odd = 1;
            int64_t value = odd << b;
            return rng_.chance(50) ? -value : value;
          }
        }
        if (b == 31 && rng_.chance(70)) return INT32_MIN;
      }
    }
    if (style == kSat8 || kind == 1) return rand_range(INT32_MIN + 0x200000, INT32_MAX - 0x200000);
    if (kind == 2) return 0;
    return rand_range(-limit, limit);
  }

  void build(Pass* p, Style style, int bank, int chunks, int rows) {
    Context& ctx = p->ctx;
    ctx.bank = bank;
    if (rows > 0) {
      p->rows_streamed = rows;
    } else {
      p->rows_streamed = rng_.chance(60) ? kRows : 8 + static_cast<int>(rng_.below(kRows - 7));
    }
    p->chunks = chunks > 0 ? chunks : 1 + static_cast<int>(rng_.below(3));
    ctx.rows = p->rows_streamed;
    ctx.cols = kPe;
    if (style == kClip || (style == kMixed && rng_.chance(30))) {
      ctx.rows = 1 + static_cast<int>(rng_.below(p->rows_streamed));
      ctx.cols = 1 + static_cast<int>(rng_.below(kPe));
    }

    ctx.factor = pick_factor(style);
    ctx.shift = static_cast<int>(rng_.below(64));
    if (style == kNormal || style == kResidual || style == kGelu) {
      ctx.factor = rand_range(1, 1 << 20) * (rng_.chance(50) ? 1 : -1);
      ctx.shift = 16 + static_cast<int>(rng_.below(16));
    }
    if (style == kTies) {
      int a = static_cast<int>(rng_.below(8));
      ctx.factor = static_cast<int32_t>((rng_.below(4) * 2 + 1) << a) * (rng_.chance(50) ? 1 : -1);
      ctx.shift = rng_.chance(30) ? 0 : a + 1 + static_cast<int>(rng_.below(30));
    }
    if (style == kShiftZero) {
      ctx.factor = rand_range(-3, 3);
      ctx.shift = 0;
    }
    if (style == kTiesLarge) {
      const int32_t factors[] = {1 << 30, -(1 << 30), INT32_MIN};
      ctx.factor = factors[rng_.below(3)];
      ctx.shift = 61 + static_cast<int>(rng_.below(3));
    }

    bool residual = style == kResidual || (style == kMixed && rng_.chance(40));
    bool gelu = style == kGelu || (style == kMixed && rng_.chance(40));

    // output rows, 4-byte shifted slices only without residual
    bool shifted = style == kShifted || (style == kMixed && !residual && rng_.chance(40));
    ctx.pitch = 8 * (static_cast<uint32_t>(kPe) / 8 + 1 + rng_.below(kMaxPitch / 8 - kPe / 8 - 1));
    if (shifted && rng_.chance(50)) ctx.pitch += 4;
    uint32_t span = static_cast<uint32_t>(kRows) * (kMaxPitch + 8) + 64;
    ctx.dst = kOutputBase + 8 * rng_.below((kOutputTop - kOutputBase - span) / 8);
    if (shifted) ctx.dst += 4;

    // residual fields are set on every pass, and only a residual pass may use them
    ctx.res_scale = static_cast<int>(rng_.below(256));
    ctx.res_shift = static_cast<int>(rng_.below(64));
    ctx.res_addr = 8 * rng_.below(kResidualTop / 8);
    if (residual) {
      ctx.residual = true;
      const int scales[] = {0, 1, 2, 127, 128, 255};
      const int shifts[] = {0, 1, 2, 7, 8, 15, 16, 17, 18, 19, 40, 63};
      ctx.res_scale = rng_.chance(50) ? scales[rng_.below(6)] : static_cast<int>(rng_.below(256));
      ctx.res_shift = rng_.chance(50) ? shifts[rng_.below(12)] : static_cast<int>(rng_.below(12));
      ctx.pitch &= ~7u;
      ctx.res_addr = kResidualBase + 8 * rng_.below((kResidualTop - kResidualBase - span) / 8);
    }

    if (gelu) {
      ctx.gelu = true;
      bool loading_open = false;
      for (int id : open_) loading_open |= passes_[id]->ctx.gelu_load;
      for (int id : contexts_) loading_open |= passes_[id]->ctx.gelu_load;
      if (!table_known_ || ((style == kGelu || rng_.chance(50)) && !loading_open)) {
        for (auto& byte : table_) byte = static_cast<uint8_t>(rng_.next());
        poke_table(table_);
        table_known_ = true;
        ctx.gelu_load = true;
      }
      p->table = table_;
    }

    // sums, biases and their split into K chunks
    p->bias.resize(kPe);
    bool big_bias = style == kSat32 || rng_.chance(20);
    for (int c = 0; c < kPe; ++c) {
      p->bias[c] = big_bias ? static_cast<int32_t>(rng_.next()) : rand_range(-(1 << 20), 1 << 20);
      if (rng_.chance(5)) p->bias[c] = 0;
    }
    p->acc.resize(static_cast<size_t>(p->rows_streamed) * kPe);
    for (int r = 0; r < p->rows_streamed; ++r) {
      for (int c = 0; c < kPe; ++c) {
        int32_t bias = p->bias[c];
        int64_t acc;
        bool overflow = (style == kSat32 && rng_.chance(60)) || rng_.chance(4);
        if (overflow && bias > 0) {
          acc = INT32_MAX - static_cast<int64_t>(rng_.next() % static_cast<uint64_t>(bias));
        } else if (overflow && bias < 0) {
          acc = INT32_MIN + static_cast<int64_t>(rng_.next() % static_cast<uint64_t>(-static_cast<int64_t>(bias)));
        } else {
          acc = pick_sum(style, ctx) - bias;
          acc = std::min<int64_t>(INT32_MAX, std::max<int64_t>(INT32_MIN, acc));
        }
        p->acc[static_cast<size_t>(r) * kPe + c] = static_cast<int32_t>(acc);
      }
    }
    p->parts.assign(p->chunks, std::vector<uint32_t>(p->acc.size()));
    for (size_t i = 0; i < p->acc.size(); ++i) {
      uint32_t rest = static_cast<uint32_t>(p->acc[i]);
      for (int k = 0; k + 1 < p->chunks; ++k) {
        uint32_t part = static_cast<uint32_t>(rand_range(-(1 << 24), 1 << 24));
        p->parts[k][i] = part;
        rest -= part;
      }
      p->parts[p->chunks - 1][i] = rest;
    }

    expect(p);
  }

  void expect(Pass* p) {
    const Context& ctx = p->ctx;
    p->writes.clear();
    p->sats = 0;
    smn::RequantParams params;
    params.factor = ctx.factor;
    params.shift = static_cast<unsigned>(ctx.shift);
    params.gelu = ctx.gelu;
    params.residual = ctx.residual;
    params.res_scale = static_cast<uint8_t>(ctx.res_scale);
    params.res_shift = static_cast<unsigned>(ctx.res_shift);
    for (int r = 0; r < ctx.rows; ++r) {
      uint32_t addr = (ctx.dst + static_cast<uint32_t>(r) * ctx.pitch) & 0x1fffff;
      Write write;
      write.pass = p->id;
      write.row = r;
      write.addr = addr & ~7u;
      int offset = static_cast<int>(addr & 7);
      for (int c = 0; c < ctx.cols; ++c) {
        int32_t acc = p->acc[static_cast<size_t>(r) * kPe + c];
        int8_t residual = static_cast<int8_t>(memory_[(ctx.res_addr + static_cast<uint32_t>(r) * ctx.pitch + c) & 0xfffff]);
        Element element = reference(acc, p->bias[c], residual, ctx, p->table);
        smn::RequantResult model = smn::requantize(acc, p->bias[c], residual, params, p->table.data());
        if (model.value != element.value || model.saturated != element.saturated) {
          report_->fail("reference and transaction model disagree on pass %d row %d column %d", p->id, r, c);
        }
        write.data[offset + c] = static_cast<uint8_t>(element.value);
        write.strb |= 1ull << (offset + c);
        p->sats += element.saturated ? 1 : 0;
      }
      p->writes.push_back(write);
    }
  }

  void clear_inputs() {
    dut_->engine_abort = 0;
    dut_->ac_valid = 0;
    dut_->ac_bias_valid = 0;
    dut_->rc_valid = 0;
    dut_->rqr_req_ready = 0;
    dut_->rqr_rsp_valid = 0;
    dut_->rqw_req_ready = 0;
    dut_->rqr_rsp_poison = 0;
    dut_->rqw_wack = 0;
  }

  // forgets all traffic, as the array, the command processor and the
  // scratchpad do on abort or reset
  void flush(bool in_reset) {
    fill_.clear();
    contexts_.clear();
    rows_.clear();
    open_.clear();
    expected_.clear();
    context_first_ = false;
    expect_ready_ = false;
    context_taken_ = false;
    dut_->rc_valid = 0;
    bank_[0] = bank_[1] = kFree;
    release_check_ = -1;
    end_cycle_[0] = end_cycle_[1] = 0;
    if (in_reset) {
      responses_.clear();
      acks_.clear();
    }
    table_known_ = false;
    sat_expected_ = sat_seen_;
    watch_full_ = -1;
  }

  void drive() {
    uint64_t now = cycle();
    for (auto it = actions_.begin(); it != actions_.end() && it->first <= now;) {
      auto action = std::move(it->second);
      it = actions_.erase(it);
      action();
    }
    if (watch_ && watch_()) watch_ = nullptr;

    bool live = dut_->rst_n && !dut_->engine_abort;

    // array: bias handoff when a bank is free, then rows in stream order
    dut_->ac_bias_valid = 0;
    if (live && !fill_.empty() && now >= next_start_) {
      Pass* p = passes_[fill_.front()].get();
      dut_->eval();
      if ((dut_->bank_free >> p->ctx.bank) & 1) {
        fill_.pop_front();
        dut_->ac_bias_valid = 1;
        dut_->ac_bias_bank = p->ctx.bank;
        for (int c = 0; c < kPe; ++c) dut_->ac_bias_data[c] = static_cast<uint32_t>(p->bias[c]);
        bank_[p->ctx.bank] = kFilling;
        bank_pass_[p->ctx.bank] = p->id;
        bias_cycle_[p->ctx.bank] = now;
        end_cycle_[p->ctx.bank] = 0;
        uint64_t start = std::max(now + 1 + rng_.below(4), last_row_ + 1);
        for (int k = 0; k < p->chunks; ++k) {
          for (int r = 0; r < p->rows_streamed; ++r) {
            rows_.push_back({start++, p->id, p->ctx.bank, r, k == 0,
                             k == p->chunks - 1 && r == p->rows_streamed - 1, k});
          }
          if (k == 0 && p->in_gap) {
            at(start + 6, p->in_gap);
            start += 16;
          }
          start += rng_.chance(30) ? rng_.below(4) : 0;
        }
        last_row_ = start - 1;
        next_start_ = last_row_ > 3 ? last_row_ - rng_.below(4) : 0;
        if (p->on_full) watch_full_ = p->id;
      }
    }

    dut_->ac_valid = 0;
    if (live && !rows_.empty() && rows_.front().cycle <= now) {
      Row row = rows_.front();
      rows_.pop_front();
      Pass* p = passes_[row.pass].get();
      dut_->ac_valid = 1;
      dut_->ac_bank = row.bank;
      dut_->ac_row = row.row;
      dut_->ac_first = row.first;
      dut_->ac_end = row.end;
      const uint32_t* values = &p->parts[row.chunk][static_cast<size_t>(row.row) * kPe];
      for (int c = 0; c < kPe; ++c) dut_->ac_data[c] = values[c];
      if (row.end) end_cycle_[row.bank] = now;
      last_stream_ = row;
      streamed_at_ = now;
      streamed_ = true;
    }

    // command processor: contexts in pass order
    if (context_taken_) {
      dut_->rc_valid = 0;
      context_taken_ = false;
    }
    if (!dut_->rc_valid && live && !contexts_.empty()) {
      Pass* p = passes_[contexts_.front()].get();
      bool offer = context_first_ || (p->hold_context ? p->full_seen && !p->on_full
                                                      : (p->full_seen || p->early));
      if (offer) {
        const Context& ctx = p->ctx;
        dut_->rc_valid = 1;
        dut_->rc_bank = ctx.bank;
        dut_->rc_mode = static_cast<uint8_t>(rng_.below(3));
        dut_->rc_dst_addr = ctx.dst;
        dut_->rc_dst_pitch = static_cast<uint16_t>(ctx.pitch);
        dut_->rc_rows_valid = static_cast<uint8_t>(ctx.rows);
        dut_->rc_cols_valid = static_cast<uint8_t>(ctx.cols);
        dut_->rc_factor = static_cast<uint32_t>(ctx.factor);
        dut_->rc_shift = static_cast<uint8_t>(ctx.shift);
        dut_->rc_gelu = ctx.gelu;
        dut_->rc_gelu_load = ctx.gelu_load;
        dut_->rc_residual = ctx.residual;
        dut_->rc_res_addr = ctx.res_addr;
        dut_->rc_res_scale = static_cast<uint8_t>(ctx.res_scale);
        dut_->rc_res_shift = static_cast<uint8_t>(ctx.res_shift);
        expect_ready_ = context_first_;
      }
    }
    if (!live) dut_->rc_valid = 0;
    context_first_ = false;

    // scratchpad
    dut_->rqr_req_ready = port_ready(&read_stall_, read_ready_);
    dut_->rqw_req_ready = port_ready(&write_stall_, write_ready_);
    dut_->rqr_rsp_valid = 0;
    dut_->rqr_rsp_poison = 0;
    for (int i = 0; i < 8; ++i) dut_->rqr_rsp_data[i] = static_cast<uint32_t>(rng_.next());
    if (!responses_.empty() && responses_.front().cycle == now) {
      uint32_t addr = responses_.front().addr;
      responses_.pop_front();
      dut_->rqr_rsp_valid = 1;
      bool table = (addr & kParamBit) != 0;
      if ((table ? poison_table_ : poison_residual_) > 0) {
        --(table ? poison_table_ : poison_residual_);
        dut_->rqr_rsp_poison = 1;
        ++poisoned_;
      }
      uint8_t bytes[32];
      for (int i = 0; i < 32; ++i) bytes[i] = static_cast<uint8_t>(rng_.next());
      if (addr & kParamBit) {
        for (int i = 0; i < 8; ++i) bytes[i] = param_[(addr + i) & 0x3fff];
      } else {
        for (int i = 0; i < 32; ++i) bytes[i] = memory_[(addr + i) & 0xfffff];
      }
      for (int i = 0; i < 8; ++i) {
        dut_->rqr_rsp_data[i] = bytes[4 * i] | (bytes[4 * i + 1] << 8) | (bytes[4 * i + 2] << 16) |
                                (static_cast<uint32_t>(bytes[4 * i + 3]) << 24);
      }
    }
    if (!responses_.empty() && responses_.front().cycle < now) {
      report_->fail("scratchpad model missed a response");
      responses_.pop_front();
    }

    // write acknowledgements, in order, also for writes accepted before an abort
    dut_->rqw_wack = 0;
    if (dut_->rst_n && !acks_.empty() && acks_.front().cycle <= now) {
      dut_->rqw_wack = 1;
      ++acked_[acks_.front().pass];
      last_ack_[acks_.front().pass] = now;
      acks_.pop_front();
    }
  }

  // ready of a port as a register of the scratchpad, never looking at valid
  bool port_ready(unsigned* stall_left, unsigned percent) {
    if (stall_run_ == 0) return rng_.chance(percent);
    if (*stall_left > 0) {
      --*stall_left;
      return false;
    }
    if (rng_.chance(percent)) return true;
    *stall_left = rng_.below(stall_run_);
    return false;
  }

  void observe() {
    uint64_t now = cycle();
    bool in_reset = !dut_->rst_n;

    if (in_reset) {
      report_->check(!dut_->rqr_req_valid && !dut_->rqw_req_valid && !dut_->rc_ready,
                     "request or rc_ready during reset");
      report_->check(dut_->bank_free == 0, "bank_free during reset");
      report_->check(!dut_->ev_valid && !dut_->pass_done && !dut_->sat_inc && !dut_->ps_release &&
                         !dut_->ps_rd_valid,
                     "pulse during reset");
    }
    if (dut_->engine_abort) {
      report_->check(!dut_->rqr_req_valid && !dut_->rqw_req_valid, "request during abort");
    }

    // sweep: banks stay taken for exactly its length
    if (dut_->rst_n && reset_end_ != UINT64_MAX) {
      uint64_t since = now - reset_end_;
      if (since < kSweepCycles) {
        report_->check(dut_->bank_free == 0, "bank_free %" PRIu64 " cycles into the sweep", since);
      } else if (since == kSweepCycles) {
        report_->check(dut_->bank_free == 3, "bank_free 0x%x when the sweep ends", dut_->bank_free);
        reset_end_ = UINT64_MAX;
      }
    }

    // context handshake
    if (expect_ready_) {
      report_->check(dut_->rc_ready, "context not taken in the first cycle after reset");
      expect_ready_ = false;
    }
    if (dut_->rc_valid && dut_->rc_ready) {
      contexts_.pop_front();
      context_taken_ = true;
    }

    // partial-sum bank states as seen by the requantizer
    if (dut_->rst_n && !dut_->engine_abort) {
      if (release_check_ >= 0) {
        report_->check((dut_->bank_free >> release_check_) & 1, "bank %d not free after release",
                       release_check_);
        release_check_ = -1;
      }
      for (int b = 0; b < 2; ++b) {
        bool full = (dut_->bank_full >> b) & 1;
        bool free = (dut_->bank_free >> b) & 1;
        if (bank_[b] == kFilling && now > bias_cycle_[b]) {
          report_->check(!free, "bank %d free while filling", b);
          if (full) {
            report_->check(end_cycle_[b] != 0 && now > end_cycle_[b] + 2,
                           "bank %d full before its last row was written", b);
            bank_[b] = kFull;
            passes_[bank_pass_[b]]->full_seen = true;
            if (watch_full_ >= 0 && passes_[watch_full_]->ctx.bank == b) {
              Pass* p = passes_[watch_full_].get();
              watch_full_ = -1;
              auto hook = std::move(p->on_full);
              p->on_full = nullptr;
              hook();
            }
          } else if (end_cycle_[b] != 0) {
            report_->check(now <= end_cycle_[b] + 6, "bank %d not full 6 cycles after its last row", b);
          }
        } else if (bank_[b] == kFull) {
          report_->check(full && !free, "bank %d left full before release", b);
        }
      }
      if (dut_->ps_release) {
        int b = dut_->ps_release_bank;
        report_->check(bank_[b] == kFull, "release of bank %d that is not full", b);
        bank_[b] = kFree;
        release_check_ = b;
      }
    }

    // residual and table reads
    if (dut_->rqr_req_valid && dut_->rqr_req_ready) {
      uint32_t addr = dut_->rqr_req_addr;
      report_->check((addr & 7) == 0, "read address 0x%x not 8-byte aligned", addr);
      if (addr & kParamBit) {
        report_->check((addr & 0xfffff) < 256, "table read at 0x%x", addr);
      }
      uint64_t when = now + kReadLatency;
      if (read_extra_ != 0 || read_spread_ != 0) when += read_extra_ + rng_.below(read_spread_ + 1);
      if (!responses_.empty()) when = std::max(when, responses_.back().cycle + 1);
      responses_.push_back({when, addr});
    }

    // output writes
    if (dut_->rqw_req_valid && dut_->rqw_req_ready) {
      ++writes_seen_;
      expected_pass_of_write_ = expected_.empty() ? -1 : expected_.front().pass;
      if (expected_.empty()) {
        report_->fail("write to 0x%x with none expected", dut_->rqw_req_addr);
      } else {
        Write want = expected_.front();
        expected_.pop_front();
        Pass* p = passes_[want.pass].get();
        uint32_t addr = dut_->rqw_req_addr;
        uint64_t strb = dut_->rqw_req_wstrb;
        report_->check(addr == want.addr && strb == want.strb,
                       "pass %d row %d: write 0x%x strobes 0x%" PRIx64 ", expected 0x%x 0x%" PRIx64,
                       want.pass, want.row, addr, strb, want.addr, want.strb);
        if (!p->tainted) {
          for (int i = 0; i < 64; ++i) {
            if (!((strb >> i) & 1)) continue;
            uint8_t got = static_cast<uint8_t>(dut_->rqw_req_wdata[i / 4] >> (8 * (i % 4)));
            if (!report_->check(got == want.data[i], "pass %d row %d byte %d: 0x%02x, expected 0x%02x",
                                want.pass, want.row, i, got, want.data[i]))
              break;
          }
        }
        for (int i = 0; i < 64; ++i) {
          if ((strb >> i) & 1) memory_[(addr + i) & 0xfffff] = static_cast<uint8_t>(dut_->rqw_req_wdata[i / 4] >> (8 * (i % 4)));
        }
        last_write_[want.pass] = now;
        ++written_[want.pass];
      }
      // most acknowledgements follow soon, some wait as for a held event
      uint64_t delay = rng_.chance(ack_slow_) ? 20 + rng_.below(200) : 2 + rng_.below(8);
      uint64_t when = std::max(now + delay, acks_.empty() ? now + 1 : acks_.back().cycle + 1);
      acks_.push_back({when, expected_pass_of_write_});
    }

    // pass completion
    if (dut_->pass_done) {
      if (open_.empty()) {
        report_->fail("pass_done with no pass open at cycle %" PRIu64, now);
      } else {
        int id = open_.front();
        open_.pop_front();
        ++passes_done_;
        bool written = expected_.empty() || expected_.front().pass != id;
        report_->check(written, "pass %d done before its last write", id);
        report_->check(last_write_.count(id) && last_write_[id] < now, "pass %d done in its last write", id);
        report_->check(acked_[id] == written_[id] && last_ack_.count(id) && last_ack_[id] < now,
                       "pass %d done before the acknowledgement of its last write", id);
        report_->check(!passes_[id]->poisoned, "pass %d done after a poisoned read", id);
      }
    }

    // saturation count
    sat_seen_ += dut_->sat_inc;

    // events
    if (dut_->ev_valid) {
      report_->check(dut_->ev_code == kEvPsumParity && dut_->ev_unit == kUnitAccum,
                     "event code 0x%x unit %d", dut_->ev_code, dut_->ev_unit);
      events_.push_back({now, static_cast<uint32_t>(dut_->ev_addr)});
      if (debug_) std::printf("event 0x%x at cycle %" PRIu64 "\n", static_cast<uint32_t>(dut_->ev_addr), now);
      report_->check((dut_->ev_addr >> 15) == 0, "event address 0x%" PRIx64 " past bit 14",
                     static_cast<uint64_t>(dut_->ev_addr));
    }
  }

  void step() {
    drive();
    dut_->eval();
    if (debug_ && cycle() < debug_) {
      std::printf("%6" PRIu64 " rst %d ab %d free %d full %d bias %d ac %d/%d rc %d/%d rd %d rel %d rqr %d/%d rqw %d/%d done %d idle %d%d\n",
                  cycle(), dut_->rst_n, dut_->engine_abort, dut_->bank_free, dut_->bank_full, dut_->ac_bias_valid,
                  dut_->ac_valid, dut_->ac_row, dut_->rc_valid, dut_->rc_ready, dut_->ps_rd_valid, dut_->ps_release,
                  dut_->rqr_req_valid, dut_->rqr_req_ready, dut_->rqw_req_valid, dut_->rqw_req_ready,
                  dut_->pass_done, dut_->accum_idle, dut_->requant_idle);
    }
    observe();
    bench_.tick();
#if VM_TRACE
    if (trace_) trace_->dump(context_->time());
#endif
  }

 public:
#if VM_TRACE
  // waveform of the run, on builds with tracing
  void trace(const char* file) {
    context_->traceEverOn(true);
    trace_ = std::make_unique<VerilatedVcdC>();
    dut_->trace(trace_.get(), 99);
    trace_->open(file);
  }
  std::unique_ptr<VerilatedVcdC> trace_;
#endif

 private:

  // corners among the written elements of an admitted pass
  void count(const Pass* p) {
    const Context& ctx = p->ctx;
    if (ctx.gelu_load) ++coverage_.gelu_loads;
    if (ctx.rows < p->rows_streamed || ctx.cols < kPe) ++coverage_.clipped;
    if ((ctx.dst | ctx.pitch) & 4) ++coverage_.shifted;
    for (int r = 0; r < ctx.rows; ++r) {
      for (int c = 0; c < ctx.cols; ++c) {
        int64_t sum = static_cast<int64_t>(p->acc[static_cast<size_t>(r) * kPe + c]) + p->bias[c];
        if (sum > INT32_MAX) ++coverage_.sat32_high;
        if (sum < INT32_MIN) ++coverage_.sat32_low;
        sum = std::min<int64_t>(INT32_MAX, std::max<int64_t>(INT32_MIN, sum));
        __int128 product = static_cast<__int128>(sum) * ctx.factor;
        int64_t q = ref_round(static_cast<int64_t>(product), ctx.shift);
        if (ctx.shift > 0) {
          __int128 unit = static_cast<__int128>(1) << ctx.shift;
          __int128 rest = product % unit;
          __int128 half = unit / 2;
          if (rest == half) ++coverage_.ties_positive;
          if (rest == -half) ++coverage_.ties_negative;
          if ((rest == half || rest == -half) && ctx.shift >= 48) ++coverage_.ties_large_shift;
        } else if (ctx.factor != 0 && sum != 0) {
          ++coverage_.ties_shift_zero;
        }
        if (ctx.residual) {
          int8_t r8 = static_cast<int8_t>(memory_[(ctx.res_addr + static_cast<uint32_t>(r) * ctx.pitch + c) & 0xfffff]);
          int64_t term = ref_round(static_cast<int64_t>(r8) * ctx.res_scale, ctx.res_shift);
          if (term != 0) ++coverage_.residual;
          q += term;
        }
        if (q > 127) ++coverage_.sat8_high;
        if (q < -128) ++coverage_.sat8_low;
        if (ctx.gelu) ++coverage_.gelu;
      }
    }
  }

 public:
  const Coverage& coverage() const { return coverage_; }

 private:
  VerilatedContext* context_;
  Dut* dut_;
  smn::Report* report_;
  smn::Bench<Dut> bench_;
  smn::Random rng_;
  std::vector<uint8_t> memory_;
  std::vector<uint8_t> param_;
  uint64_t debug_;
  std::array<uint8_t, 256> table_{};
  bool table_known_ = false;

  std::vector<std::unique_ptr<Pass>> passes_;
  std::deque<int> fill_;
  std::deque<int> contexts_;
  std::deque<int> open_;
  std::deque<Row> rows_;
  std::deque<Write> expected_;
  std::deque<Response> responses_;
  std::deque<Ack> acks_;
  std::map<int, unsigned> written_;
  std::map<int, unsigned> acked_;
  std::map<int, uint64_t> last_ack_;
  int expected_pass_of_write_ = -1;
  unsigned ack_slow_ = 2;
  unsigned poison_residual_ = 0;
  unsigned poison_table_ = 0;
  unsigned poisoned_ = 0;
  std::multimap<uint64_t, std::function<void()>> actions_;
  std::function<bool()> watch_;
  Row last_stream_{};
  uint64_t streamed_at_ = 0;
  bool streamed_ = false;
  std::map<int, uint64_t> last_write_;
  std::vector<std::pair<uint64_t, uint32_t>> events_;

  int watch_full_ = -1;
  int bank_pass_[2] = {0, 0};
  uint64_t last_row_ = 0;
  uint64_t next_start_ = 0;
  BankState bank_[2] = {kFree, kFree};
  uint64_t bias_cycle_[2] = {0, 0};
  uint64_t end_cycle_[2] = {0, 0};
  int release_check_ = -1;
  uint64_t reset_end_ = UINT64_MAX;
  bool context_first_ = false;
  bool expect_ready_ = false;
  bool context_taken_ = false;

  unsigned read_ready_ = 100;
  unsigned write_ready_ = 100;
  unsigned stall_run_ = 0;
  unsigned read_extra_ = 0;
  unsigned read_spread_ = 0;
  unsigned read_stall_ = 0;
  unsigned write_stall_ = 0;
  unsigned context_early_ = 50;
  unsigned same_bank_ = 10;

  uint64_t sat_seen_ = 0;
  uint64_t sat_expected_ = 0;
  Coverage coverage_;
  unsigned writes_seen_ = 0;
  unsigned passes_done_ = 0;
  unsigned drain_aborts_ = 0;
};

}  // namespace

namespace {

const Style kAllStyles[] = {kNormal, kTies,    kTiesLarge, kSat32,     kSat8, kResidual,
                            kGelu,   kClip,    kShifted,   kShiftZero, kMixed};

// admits a batch of passes on alternating banks and runs them to the end
void batch(Harness& h, int passes, int* bank, bool random_style, Style style = kMixed) {
  for (int i = 0; i < passes && h.running(); ++i) {
    Style pick = random_style ? kAllStyles[h.rng().below(kStyles)] : style;
    *bank = h.next_bank(*bank);
    h.admit(h.make_pass(pick, *bank));
  }
}

void test_arith(Harness& h, smn::Report& report) {
  int bank = 1;
  h.set_same_bank(0);
  for (int round = 0; round < 2 && h.running(); ++round) {
    if (round == 1) h.set_ready(60, 50);
    for (Style style : kAllStyles) {
      batch(h, 3, &bank, false, style);
      h.drain(20000);
    }
  }

  const Coverage& cover = h.coverage();
  report.check(cover.ties_positive > 0 && cover.ties_negative > 0, "no ties of both signs");
  report.check(cover.ties_large_shift > 0, "no ties at large shifts");
  report.check(cover.ties_shift_zero > 0, "no elements with shift zero");
  report.check(cover.sat32_high > 0 && cover.sat32_low > 0, "sat32 not hit at both ends");
  report.check(cover.sat8_high > 0 && cover.sat8_low > 0, "sat8 not hit at both ends");
  report.check(cover.residual > 0, "no residual term");
  report.check(cover.gelu > 0 && cover.gelu_loads > 1, "gelu table not used or not reloaded");
  report.check(cover.clipped > 0 && cover.shifted > 0, "no clipped or shifted pass");
  std::printf("ties %" PRIu64 "/%" PRIu64 " large %" PRIu64 " sat32 %" PRIu64 "/%" PRIu64
              " sat8 %" PRIu64 "/%" PRIu64 " residual %" PRIu64 " gelu %" PRIu64 " loads %" PRIu64
              "\n",
              cover.ties_positive, cover.ties_negative, cover.ties_large_shift, cover.sat32_high,
              cover.sat32_low, cover.sat8_high, cover.sat8_low, cover.residual, cover.gelu,
              cover.gelu_loads);
}

void test_traffic(Harness& h, smn::Report& report) {
  int bank = 0;
  const unsigned readies[][2] = {{100, 100}, {70, 40}, {30, 90}, {90, 20}};
  for (const auto& ready : readies) {
    if (!h.running()) break;
    h.set_ready(ready[0], ready[1]);
    h.set_context_early(h.rng().below(100));
    h.set_same_bank(h.rng().below(30));
    batch(h, 16, &bank, true);
    h.drain(200000);
  }
  report.check(h.passes_done() == 64, "%u passes done, expected 64", h.passes_done());
}

void expect_event(Harness& h, smn::Report& report, uint32_t addr, uint64_t limit) {
  uint64_t start = h.cycle();
  while (h.running() && h.events().empty() && h.cycle() - start < limit) h.run(1);
  if (!report.check(!h.events().empty(), "no parity event within %" PRIu64 " cycles", limit)) return;
  h.run(4);
  report.check(h.events().size() == 1, "%zu parity events, expected one", h.events().size());
  report.check_eq(h.events().front().second, addr, "parity event address");
  h.clear_events();
}

void test_parity(Harness& h, smn::Report& report) {
  int bank = 0;
  h.set_ready(80, 70);
  batch(h, 4, &bank, true);
  h.drain(50000);

  // drain read: two columns of one row, the lower one is reported
  for (int round = 0; round < 4 && h.running(); ++round) {
    bank = h.next_bank(bank);
    Pass* p = h.make_pass(kNormal, bank);
    int row = static_cast<int>(h.rng().below(p->ctx.rows));
    int low = static_cast<int>(h.rng().below(kPe));
    int high = low + static_cast<int>(h.rng().below(kPe - low));
    int bit = round == 1 ? 32 : static_cast<int>(h.rng().below(33));
    p->hold_context = true;
    int b = bank;
    p->on_full = [&h, p, b, row, low, high, bit]() {
      h.flip(b, row, low, bit);
      if (high != low) h.flip(b, row, high, static_cast<int>(h.rng().below(33)));
      p->tainted = true;
    };
    h.admit(p);
    expect_event(h, report, (static_cast<uint32_t>(b) << 14) | (row << 8) | low, 3000);
    h.run(h.rng().below(20));
    h.abort(3);
    batch(h, 3, &bank, true);
    h.drain(50000);
  }

  // accumulation read between two K chunks
  for (int round = 0; round < 4 && h.running(); ++round) {
    bank = h.next_bank(bank);
    Pass* p = h.make_pass(kNormal, bank, 2);
    int row = static_cast<int>(h.rng().below(p->rows_streamed));
    int column = static_cast<int>(h.rng().below(kPe));
    int bit = round == 0 ? 32 : static_cast<int>(h.rng().below(33));
    int b = bank;
    p->in_gap = [&h, p, b, row, column, bit]() {
      h.flip(b, row, column, bit);
      p->tainted = true;
    };
    h.admit(p);
    expect_event(h, report, (static_cast<uint32_t>(b) << 14) | (row << 8) | column, 3000);
    h.abort(1 + h.rng().below(6));
    batch(h, 3, &bank, true);
    h.drain(50000);
  }

  report.check(h.events().empty(), "parity event on clean traffic");
}

// parity faults on the accumulate read of one bank and the drain read of the
// other in the same cycle
void test_parity_pair(Harness& h, smn::Report& report) {
  int bank = 0;
  h.set_same_bank(0);
  batch(h, 4, &bank, true);
  h.drain(50000);
  report.check(h.events().empty(), "parity event on clean traffic");

  unsigned met_rounds = 0;
  for (int round = 0; round < 6 && h.running(); ++round) {
    int drained = round % 2;
    Pass* full = h.make_pass(kNormal, drained, 1, kRows);
    int chunks = 2 + static_cast<int>(h.rng().below(2));
    Pass* filling = h.make_pass(kNormal, 1 - drained, chunks, 24 + static_cast<int>(h.rng().below(17)));

    // the pair is planted at one of the first coincident reads
    unsigned skip = h.rng().below(4);
    int fill_column = static_cast<int>(h.rng().below(kPe));
    int drain_column = static_cast<int>(h.rng().below(kPe));
    int fill_bit = round == 0 ? 32 : static_cast<int>(h.rng().below(33));
    int drain_bit = round == 1 ? 32 : static_cast<int>(h.rng().below(33));
    bool met = false;
    uint64_t met_cycle = 0;
    uint32_t fill_addr = 0;
    uint32_t drain_addr = 0;
    h.watch([&]() {
      int fill_bank = 0;
      int fill_row = 0;
      int drain_bank = 0;
      int drain_row = 0;
      if (!h.fill_read(&fill_bank, &fill_row) || !h.drain_read(&drain_bank, &drain_row)) return false;
      if (fill_bank != filling->ctx.bank || drain_bank != full->ctx.bank) return false;
      if (skip > 0) {
        --skip;
        return false;
      }
      h.flip(fill_bank, fill_row, fill_column, fill_bit);
      h.flip(drain_bank, drain_row, drain_column, drain_bit);
      filling->tainted = true;
      full->tainted = true;
      fill_addr = (static_cast<uint32_t>(fill_bank) << 14) | (fill_row << 8) | fill_column;
      drain_addr = (static_cast<uint32_t>(drain_bank) << 14) | (drain_row << 8) | drain_column;
      met_cycle = h.cycle();
      met = true;
      return true;
    });
    h.admit(full);
    h.admit(filling);

    uint64_t start = h.cycle();
    while (h.running() && !met && h.cycle() - start < 3000) h.run(1);
    h.watch(nullptr);
    if (!report.check(met, "round %d: no accumulate read met a drain read of the other bank", round)) {
      h.drain(50000);
      continue;
    }
    ++met_rounds;

    // both faults, each once, and nothing else
    start = h.cycle();
    while (h.running() && h.events().size() < 2 && h.cycle() - start < 64) h.run(1);
    h.run(8);
    const auto& events = h.events();
    report.check(events.size() == 2, "round %d: %zu parity events, expected 2", round, events.size());
    unsigned fill_seen = 0;
    unsigned drain_seen = 0;
    for (const auto& event : events) {
      if (event.second == fill_addr) {
        ++fill_seen;
      } else if (event.second == drain_addr) {
        ++drain_seen;
      } else {
        report.fail("round %d: parity event address 0x%x, expected 0x%x and 0x%x", round, event.second,
                    fill_addr, drain_addr);
      }
      report.check(event.first > met_cycle && event.first <= met_cycle + 16,
                   "round %d: parity event at cycle %" PRIu64 " for reads at cycle %" PRIu64, round,
                   event.first, met_cycle);
    }
    report.check(fill_seen == 1, "round %d: accumulate read fault 0x%x reported %u times", round, fill_addr,
                 fill_seen);
    report.check(drain_seen == 1, "round %d: drain read fault 0x%x reported %u times", round, drain_addr,
                 drain_seen);
    h.clear_events();

    h.abort(3);
    batch(h, 3, &bank, true);
    h.drain(50000);
    report.check(h.events().empty(), "round %d: parity event on clean traffic", round);
    h.clear_events();
  }
  report.check(met_rounds == 6, "reads met in %u of 6 rounds", met_rounds);
}

void test_abort(Harness& h, smn::Report& report) {
  int bank = 0;
  unsigned aborted = 0;
  for (int round = 0; round < 8 && h.running(); ++round) {
    h.set_ready(40 + h.rng().below(61), 30 + h.rng().below(71));
    batch(h, 5, &bank, true);
    unsigned target = h.writes_seen() + 1 + h.rng().below(150);
    // odd rounds may also stop before the first write, in the fill or the table load
    uint64_t until = h.cycle() + 3000;
    while (h.running() && h.writes_seen() < target && h.cycle() < until) {
      h.run(1);
      if (round % 2 && h.rng().chance(1)) break;
    }
    h.abort(1 + h.rng().below(10));
    ++aborted;
    batch(h, 2, &bank, true);
    h.drain(50000);
  }
  report.check(aborted == 8, "aborted %u times", aborted);
  report.check(h.drain_aborts() >= 3, "only %u aborts in mid-drain", h.drain_aborts());
  report.check(h.events().empty(), "parity event on clean traffic");
}

// a pass whose residual row or table came back poisoned never completes,
// even once all its writes are acknowledged, and the abort clears it
// a scratchpad with request buffers: ready stalls that ignore valid and late
// read responses, in mixed traffic, in every style and around aborts
void test_latency(Harness& h, smn::Report& report) {
  int bank = 0;
  const unsigned settings[][5] = {{100, 100, 4, 1, 6}, {70, 50, 6, 0, 12}, {50, 80, 3, 3, 30}, {90, 30, 8, 0, 3}};
  for (const auto& setting : settings) {
    if (!h.running()) break;
    h.set_ready(setting[0], setting[1]);
    h.set_buffered(setting[2], setting[3], setting[4]);
    h.set_context_early(h.rng().below(100));
    h.set_same_bank(h.rng().below(30));
    batch(h, 16, &bank, true);
    h.drain(200000);
  }
  report.check(h.passes_done() == 64, "%u passes done, expected 64", h.passes_done());

  h.set_same_bank(0);
  h.set_buffered(5, 0, 20);
  for (Style style : kAllStyles) {
    if (!h.running()) break;
    batch(h, 2, &bank, false, style);
    h.drain(50000);
  }
  report.check(h.passes_done() == 64u + 2u * kStyles, "%u passes done, expected %d", h.passes_done(),
               64 + 2 * kStyles);

  unsigned aborted = 0;
  size_t dropped = 0;
  for (int round = 0; round < 8 && h.running(); ++round) {
    h.set_ready(40 + h.rng().below(61), 30 + h.rng().below(71));
    h.set_buffered(1 + h.rng().below(8), h.rng().below(4), round % 2 ? 40 : 10);
    batch(h, 5, &bank, true);
    unsigned target = h.writes_seen() + 1 + h.rng().below(150);
    uint64_t until = h.cycle() + 3000;
    while (h.running() && h.writes_seen() < target && h.cycle() < until) {
      h.run(1);
      if (round % 2 && h.rng().chance(1)) break;
    }
    dropped += h.reads_pending();
    h.abort(1 + h.rng().below(10));
    ++aborted;
    unsigned done = h.passes_done();
    batch(h, 2, &bank, true);
    h.drain(50000);
    report.check(h.passes_done() == done + 2, "round %d: %u passes done after the abort, expected 2", round,
                 h.passes_done() - done);
  }
  report.check(aborted == 8, "aborted %u times", aborted);
  std::printf("reads in flight at an abort %zu\n", dropped);
  report.check(dropped > 0, "no read was in flight at an abort");
  report.check(h.events().empty(), "parity event on clean traffic");
}

void test_poison(Harness& h, smn::Report& report) {
  int bank = 0;
  h.set_ready(80, 70);
  batch(h, 3, &bank, true);
  h.drain(50000);
  for (int round = 0; round < 8 && h.running(); ++round) {
    bank = h.next_bank(bank);
    bool table = round % 3 == 2;
    Pass* p = h.make_pass(table ? kGelu : kResidual, bank);
    p->poisoned = true;
    p->tainted = true;
    unsigned poisoned = h.poisoned();
    unsigned done = h.passes_done();
    h.poison(table ? 0 : 1 + h.rng().below(static_cast<uint32_t>(p->ctx.rows)), table ? 1 : 0);
    h.admit(p);
    uint64_t start = h.cycle();
    while (h.running() && (h.written(p->id) < p->writes.size() || h.acked(p->id) < p->writes.size())) {
      h.run(1);
      if (h.cycle() - start > 20000) {
        report.fail("writes of the poisoned pass %d not acknowledged", p->id);
        break;
      }
    }
    h.run(50);
    report.check(h.poisoned() > poisoned, "no poisoned response in round %d", round);
    report.check(h.passes_done() == done, "poisoned pass %d reported done", p->id);
    h.poison(0, 0);
    h.give_up(p->id);
    h.abort(1 + h.rng().below(5));
    batch(h, 3, &bank, true);
    h.drain(50000);
  }
  report.check(h.events().empty(), "parity event on clean traffic");
}

void test_reset(Harness& h, smn::Report& report) {
  int bank = 0;
  h.garble_banks(77);
  h.reset(3, false);
  h.sweep_clean();
  batch(h, 4, &bank, true);
  h.drain(50000);
  for (int round = 0; round < 5 && h.running(); ++round) {
    h.set_ready(50 + h.rng().below(51), 40 + h.rng().below(61));
    batch(h, 5, &bank, true);
    h.run(50 + h.rng().below(600));
    h.reset(1 + h.rng().below(5), true);
    batch(h, 3, &bank, true);
    h.drain(50000);
  }
  report.check(h.events().empty(), "parity event on clean traffic");
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  auto dut = std::make_unique<Dut>(context.get());
  smn::Report report(context.get(), "requant_traffic");
  Harness h(context.get(), dut.get(), &report);

#if VM_TRACE
  if (smn::plusarg_u64(context.get(), "trace", 0)) h.trace("requant.vcd");
#endif
  h.reset(4, false);
  std::string name = report.name();
  if (name == "requant_arith") {
    test_arith(h, report);
  } else if (name == "requant_parity") {
    test_parity(h, report);
  } else if (name == "requant_parity_pair") {
    test_parity_pair(h, report);
  } else if (name == "requant_abort") {
    test_abort(h, report);
  } else if (name == "requant_reset") {
    test_reset(h, report);
  } else if (name == "requant_poison") {
    test_poison(h, report);
  } else if (name == "requant_latency") {
    test_latency(h, report);
  } else if (name.rfind("requant_", 0) == 0) {
    test_traffic(h, report);
    if (name != "requant_traffic") test_arith(h, report);
  } else {
    report.fail("unknown test %s", name.c_str());
  }
  std::printf("%u passes, %u writes, %" PRIu64 " cycles, %" PRIu64 " checks\n", h.passes_done(),
              h.writes_seen(), h.cycle(), report.checks());
  dut->final();
#if VM_TRACE
  if (h.trace_) h.trace_->close();
#endif
  return report.finish();
}
