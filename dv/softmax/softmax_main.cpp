#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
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
#include "Vsmn_softmax.h"
#include "smn_tb.h"

#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

namespace {

using Dut = Vsmn_softmax;

constexpr int kReadLatency = 5;
constexpr int kBeat = 32;
constexpr int kMaxKeys = 512;
constexpr int kTableWords = 32;
constexpr uint32_t kParamBit = 1u << 20;
constexpr uint32_t kParamBytes = 16384;
constexpr uint32_t kExpOffset = 0x100;
constexpr uint32_t kSpadBytes = 1u << 20;
constexpr uint32_t kActBase = 0x40000;
constexpr uint32_t kSrcTop = 0xa0000;
constexpr uint32_t kDstTop = 0x100000;
constexpr int kAcceptLimit = 30;
constexpr int kMaxStall = 24;

// score patterns of a step's rows
enum Pattern { kUniform, kNarrow, kEqual, kExtremes, kPatterns };

// exponential tables
enum Table { kDecay, kRandom, kSparse, kZeroHead, kTables };

struct Step {
  int id = 0;
  uint32_t src = 0;
  uint32_t dst = 0;
  uint32_t src_pitch = 32;
  uint32_t dst_pitch = 32;
  int rows = 1;
  int keys = 8;
  Pattern pattern = kUniform;
  bool new_table = false;
  Table table = kDecay;
  int poison_read = -1;
  bool in_place() const { return src == dst; }
  int beats() const { return (keys + kBeat - 1) / kBeat; }
};

struct Expected {
  std::array<uint8_t, kBeat> data{};
  uint32_t strb = 0;
  int row = 0;
  bool written = false;
};

struct Coverage {
  uint64_t rows = 0;
  uint64_t in_place_steps = 0;
  uint64_t out_of_place_steps = 0;
  uint64_t zero_sums = 0;
  uint64_t one_valid = 0;
  uint64_t all_valid = 0;
  uint64_t saturated = 0;
  uint64_t partial_beats = 0;
  uint64_t stalls = 0;
  uint64_t equal_rows = 0;
  uint64_t late_responses = 0;
  uint64_t late_wacks = 0;
  uint64_t delayed_responses = 0;
  uint64_t dropped_after_abort = 0;
};

class Harness {
 public:
  Harness(VerilatedContext* context, Dut* dut, smn::Report* report)
      : context_(context),
        dut_(dut),
        report_(report),
        bench_(context, dut, report, 20000000),
        rng_(report->seed()),
        mem_(kSpadBytes),
        gold_(kSpadBytes),
        param_(kParamBytes) {
    for (auto& byte : mem_) byte = static_cast<uint8_t>(rng_.next());
    gold_ = mem_;
    for (auto& byte : param_) byte = static_cast<uint8_t>(rng_.next());
    install_table(kDecay);
    mask_.assign(kMaxKeys, true);
    debug_ = smn::plusarg_u64(context, "debug", 0);
    dut_->sx_valid = 0;
    dut_->__SYM__abort = 0;
    dut_->smx_req_ready = 0;
    dut_->smx_rsp_valid = 0;
    dut_->smx_rsp_poison = 0;
    dut_->smx_wack = 0;
    drive_mask();
  }

  smn::Random& rng() { return rng_; }
  const Coverage& coverage() const { return coverage_; }
  uint64_t cycle() const { return bench_.cycle(); }
  bool running() const { return bench_.running() && report_->failures() == 0; }
  int steps_done() const { return steps_done_; }

  // port behavior: percent of cycles ready and the range of write
  // acknowledgement delays
  void set_port(unsigned ready, unsigned wack_min, unsigned wack_spread) {
    ready_ = ready;
    wack_min_ = wack_min;
    wack_spread_ = wack_spread;
  }

  // A port with a request buffer: ready comes from a register and stalls
  // whatever the unit presents, and every response may come back later than
  // the pipeline's minimum, in order.
  void set_buffered(unsigned long_stall, unsigned extra_delay) {
    buffered_ = true;
    long_stall_ = long_stall;
    extra_delay_ = extra_delay;
  }

  // every response this many cycles later than the minimum
  void set_extra_fixed(unsigned extra) { extra_fixed_ = extra; }

  void set_mask(const std::vector<bool>& mask) {
    if (!report_->check(idle_state(), "mask changed while a step is in flight")) return;
    mask_ = mask;
    drive_mask();
  }

  void set_mask_random(unsigned percent, int at_least_below) {
    std::vector<bool> mask(kMaxKeys);
    for (auto&& bit : mask) bit = rng_.chance(percent);
    mask[rng_.below(static_cast<uint32_t>(at_least_below))] = true;
    set_mask(mask);
  }

  void reset(unsigned cycles) {
    dut_->rst_n = 0;
    for (unsigned i = 0; i < cycles; ++i) step();
    dut_->rst_n = 1;
  }

  void queue(const Step& s) { queue_.push_back(s); }

  // runs until every queued step is done, or the unit holds a poisoned step
  bool drain(uint64_t limit) {
    return run_until([&]() { return queue_.empty() && !active_ && idle_seen_; }, limit,
                     "steps to finish");
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && bench_.running(); ++i) step();
  }

  template <class Condition>
  bool run_until(Condition done, uint64_t limit, const char* what) {
    for (uint64_t i = 0; i < limit && bench_.running(); ++i) {
      if (done()) return true;
      step();
    }
    if (done()) return true;
    report_->fail("%s: not within %" PRIu64 " cycles", what, limit);
    return false;
  }

  bool active() const { return active_; }
  bool idle_now() {
    dut_->eval();
    return dut_->idle;
  }
  uint64_t accept_cycle() const { return accept_cycle_; }
  uint64_t done_cycle() const { return done_cycle_; }
  uint64_t writes_seen() const { return writes_seen_; }
  uint64_t reads_seen() const { return reads_seen_; }
  uint64_t row_write_cycle(int row) const {
    auto it = row_first_write_.find(row);
    return it == row_first_write_.end() ? 0 : it->second;
  }

  // the step is dropped by an abort or a reset, so its writes are no longer
  // predicted and the expected image follows what was written
  void forget_step() {
    active_ = false;
    expected_.clear();
    poisoned_ = false;
    gold_ = mem_;
  }

  // the step is dropped at the end of the first cycle of the abort
  void abort_for(unsigned cycles) {
    dut_->__SYM__abort = 1;
    for (unsigned i = 0; i < cycles && bench_.running(); ++i) {
      step();
      forget_step();
    }
    dut_->__SYM__abort = 0;
  }

  // engine reset, which also resets the scratchpad, so no response or
  // acknowledgement of before arrives
  void reset_midway(unsigned cycles) {
    dut_->rst_n = 0;
    responses_.clear();
    wacks_.clear();
    for (unsigned i = 0; i < cycles && bench_.running(); ++i) {
      responses_.clear();
      wacks_.clear();
      step();
    }
    dut_->rst_n = 1;
    forget_step();
    queue_.clear();
    dut_->sx_valid = 0;
  }

  void install_table(Table kind) {
    std::array<uint8_t, 256> table{};
    for (int d = 0; d < 256; ++d) {
      switch (kind) {
        case kDecay:
          table[d] = static_cast<uint8_t>(std::lround(255.0 * std::exp(-d / 16.0)));
          break;
        case kRandom:
          table[d] = static_cast<uint8_t>(rng_.next());
          break;
        case kSparse:
          table[d] = rng_.chance(30) ? static_cast<uint8_t>(rng_.next()) : 0;
          break;
        default:
          table[d] = d < 4 ? 0 : static_cast<uint8_t>(std::lround(255.0 * std::exp(-d / 8.0)));
          break;
      }
    }
    for (int d = 0; d < 256; ++d) param_[kExpOffset + d] = table[d];
  }

  void step() {
    drive();
    dut_->eval();
    if (debug_ && cycle() < debug_) {
      std::printf("%6" PRIu64 " rst %d ab %d sx %d/%d done %d idle %d req %d/%d w %d 0x%06x rsp %d wack %d\n",
                  cycle(), dut_->rst_n, dut_->__SYM__abort, dut_->sx_valid, dut_->sx_ready, dut_->sx_done,
                  dut_->idle, dut_->smx_req_valid, dut_->smx_req_ready, dut_->smx_req_write,
                  dut_->smx_req_addr, dut_->smx_rsp_valid, dut_->smx_wack);
    }
    observe();
    bench_.tick();
#if VM_TRACE
    if (trace_) trace_->dump(context_->time());
#endif
  }

  bool poisoned_held() const { return active_ && poisoned_; }
  uint64_t last_activity() const { return last_activity_; }

#if VM_TRACE
  void trace(const char* file) {
    context_->traceEverOn(true);
    trace_ = std::make_unique<VerilatedVcdC>();
    dut_->trace(trace_.get(), 99);
    trace_->open(file);
  }
  std::unique_ptr<VerilatedVcdC> trace_;
#endif

 private:
  struct Response {
    uint64_t cycle;
    uint32_t addr;
    bool poison;
  };

  bool idle_state() const { return !active_ && responses_.empty() && wacks_.empty(); }

  void drive_mask() {
    for (int w = 0; w < kMaxKeys / 32; ++w) {
      uint32_t word = 0;
      for (int b = 0; b < 32; ++b) word |= static_cast<uint32_t>(mask_[w * 32 + b]) << b;
      dut_->job_mask[w] = word;
    }
  }

  void drive() {
    uint64_t now = cycle();
    bool live = dut_->rst_n && !dut_->__SYM__abort;

    // step handshake, fields held until taken
    if (live && !queue_.empty()) {
      const Step& s = queue_.front();
      dut_->sx_valid = 1;
      dut_->sx_src_addr = s.src;
      dut_->sx_dst_addr = s.dst;
      dut_->sx_src_pitch = static_cast<uint16_t>(s.src_pitch);
      dut_->sx_dst_pitch = static_cast<uint16_t>(s.dst_pitch);
      dut_->sx_rows = static_cast<uint16_t>(s.rows);
      dut_->sx_keys = static_cast<uint16_t>(s.keys);
    } else {
      dut_->sx_valid = 0;
    }

    // read responses, garbage on the bus otherwise
    dut_->smx_rsp_valid = 0;
    dut_->smx_rsp_poison = rng_.chance(50);
    for (int i = 0; i < 8; ++i) dut_->smx_rsp_data[i] = static_cast<uint32_t>(rng_.next());
    if (!responses_.empty() && responses_.front().cycle == now) {
      Response rsp = responses_.front();
      responses_.pop_front();
      uint8_t bytes[kBeat];
      for (auto& byte : bytes) byte = static_cast<uint8_t>(rng_.next());
      if (rsp.addr & kParamBit) {
        for (int i = 0; i < 8; ++i) bytes[i] = param_[(rsp.addr + i) & (kParamBytes - 1)];
      } else {
        for (int i = 0; i < kBeat; ++i) bytes[i] = mem_[(rsp.addr + i) & (kSpadBytes - 1)];
      }
      dut_->smx_rsp_valid = 1;
      dut_->smx_rsp_poison = rsp.poison;
      if (!active_) ++coverage_.late_responses;
      if (!active_ && !dut_->__SYM__abort) ++coverage_.dropped_after_abort;
      for (int i = 0; i < 8; ++i) {
        dut_->smx_rsp_data[i] = bytes[4 * i] | (bytes[4 * i + 1] << 8) | (bytes[4 * i + 2] << 16) |
                                (static_cast<uint32_t>(bytes[4 * i + 3]) << 24);
      }
    }
    if (!responses_.empty() && responses_.front().cycle < now) {
      report_->fail("scratchpad model missed a response");
      responses_.pop_front();
    }

    // write acknowledgements, in order, at most one a cycle
    dut_->smx_wack = 0;
    if (!wacks_.empty() && wacks_.front() == now) {
      wacks_.pop_front();
      dut_->smx_wack = 1;
      if (!active_) ++coverage_.late_wacks;
    }

    if (buffered_) {
      dut_->smx_req_ready = ready_reg_;
      dut_->eval();
      if (dut_->smx_req_valid && !ready_reg_) ++coverage_.stalls;
      return;
    }

    // ready may depend on valid, and a request waits at most kAcceptLimit
    dut_->eval();
    bool ready = rng_.chance(ready_);
    if (dut_->smx_req_valid) {
      if (!ready) ++coverage_.stalls;
      if (refused_ >= kAcceptLimit) ready = true;
      refused_ = ready ? 0 : refused_ + 1;
    }
    dut_->smx_req_ready = ready;
  }

  bool is_source_beat(uint32_t addr, int* row, int* beat) const {
    const Step& s = step_;
    if (addr < s.src) return false;
    uint32_t offset = addr - s.src;
    uint32_t r = offset / s.src_pitch;
    uint32_t within = offset % s.src_pitch;
    if (r >= static_cast<uint32_t>(s.rows) || within % kBeat != 0 ||
        within >= static_cast<uint32_t>(s.beats() * kBeat))
      return false;
    *row = static_cast<int>(r);
    *beat = static_cast<int>(within / kBeat);
    return true;
  }

  void accept(const Step& s) {
    step_ = s;
    active_ = true;
    poisoned_ = false;
    accept_cycle_ = cycle();
    expected_.clear();
    reads_.clear();
    table_reads_ = 0;
    step_reads_ = 0;
    row_first_write_.clear();
    if (s.new_table) install_table(s.table);
    fill_rows(s);

    // expected probabilities from the reference arithmetic
    std::vector<bool> valid(s.keys);
    int valid_count = 0;
    for (int j = 0; j < s.keys; ++j) {
      valid[j] = mask_[j];
      valid_count += valid[j];
    }
    if (valid_count == 1) ++coverage_.one_valid;
    if (valid_count == s.keys) ++coverage_.all_valid;
    const uint8_t* table = &param_[kExpOffset];
    std::vector<std::vector<uint8_t>> rows(s.rows);
    for (int r = 0; r < s.rows; ++r) {
      std::vector<int8_t> scores(s.keys);
      for (int j = 0; j < s.keys; ++j) scores[j] = static_cast<int8_t>(gold_[s.src + r * s.src_pitch + j]);
      rows[r] = smn::softmax_row(scores, valid, table);

      // coverage of the row's sum and saturation, counted independently
      int mx = -128;
      for (int j = 0; j < s.keys; ++j)
        if (valid[j]) mx = std::max(mx, static_cast<int>(scores[j]));
      uint32_t sum = 0;
      bool equal = valid_count > 1;
      for (int j = 0; j < s.keys; ++j) {
        if (!valid[j]) continue;
        sum += table[mx - scores[j]];
        if (scores[j] != mx) equal = false;
      }
      if (sum == 0) ++coverage_.zero_sums;
      if (equal) ++coverage_.equal_rows;
      for (int j = 0; j < s.keys; ++j)
        if (rows[r][j] == 255) {
          ++coverage_.saturated;
          break;
        }
      ++coverage_.rows;
    }
    for (int r = 0; r < s.rows; ++r) {
      for (int b = 0; b < s.beats(); ++b) {
        Expected e;
        e.row = r;
        for (int i = 0; i < kBeat; ++i) {
          int j = b * kBeat + i;
          if (j < s.keys) {
            e.strb |= 1u << i;
            e.data[i] = rows[r][j];
            gold_[s.dst + r * s.dst_pitch + j] = rows[r][j];
          }
        }
        if (e.strb != 0xffffffffu) ++coverage_.partial_beats;
        expected_[s.dst + r * s.dst_pitch + b * kBeat] = e;
      }
    }
    if (s.in_place())
      ++coverage_.in_place_steps;
    else
      ++coverage_.out_of_place_steps;
  }

  void fill_rows(const Step& s) {
    for (int r = 0; r < s.rows; ++r) {
      int base = static_cast<int>(static_cast<int8_t>(rng_.next()));
      uint32_t row = s.src + r * s.src_pitch;
      for (uint32_t j = 0; j < s.src_pitch; ++j) {
        int value = 0;
        switch (s.pattern) {
          case kUniform:
            value = static_cast<int8_t>(rng_.next());
            break;
          case kNarrow:
            value = std::clamp(base + static_cast<int>(rng_.below(9)) - 4, -128, 127);
            break;
          case kEqual:
            value = base;
            break;
          default:
            value = rng_.chance(50) ? 127 : -128;
            break;
        }
        // the bytes past the keys keep whatever they held
        if (static_cast<int>(j) >= s.keys) continue;
        mem_[row + j] = static_cast<uint8_t>(value);
        gold_[row + j] = static_cast<uint8_t>(value);
      }
    }
  }

  // the next cycle's ready, never low for more than kAcceptLimit cycles
  void next_ready() {
    bool ready = rng_.chance(ready_);
    if (stall_left_ > 0) {
      --stall_left_;
      ready = false;
    } else if (long_stall_ && rng_.chance(long_stall_)) {
      stall_left_ = static_cast<int>(rng_.below(kMaxStall));
      ready = false;
    }
    if (refused_ >= kAcceptLimit) {
      ready = true;
      stall_left_ = 0;
    }
    refused_ = ready ? 0 : refused_ + 1;
    ready_reg_ = ready;
  }

  void observe() {
    uint64_t now = cycle();
    if (buffered_) next_ready();

    if (!dut_->rst_n) {
      report_->check(!dut_->smx_req_valid && !dut_->sx_ready && !dut_->sx_done,
                     "request, ready or done during reset");
      return;
    }
    if (dut_->__SYM__abort) {
      report_->check(!dut_->smx_req_valid && !dut_->sx_ready, "request or ready during abort");
    }
    idle_seen_ = dut_->idle;
    if (dut_->idle) {
      report_->check(!active_, "idle while a step is held");
      report_->check(responses_.empty() && wacks_.empty(), "idle with requests outstanding");
      report_->check(!dut_->smx_req_valid, "idle with a request");
    }

    // step handshake
    if (dut_->sx_valid && dut_->sx_ready) {
      report_->check(!active_, "step taken while another is held");
      Step s = queue_.front();
      queue_.pop_front();
      accept(s);
    }

    // requests
    if (dut_->smx_req_valid && dut_->smx_req_ready) {
      last_activity_ = now;
      uint32_t addr = dut_->smx_req_addr;
      if (!dut_->smx_req_write) {
        ++reads_seen_;
        bool poison = false;
        if (!report_->check(active_, "read of 0x%x with no step", addr)) return;
        if (addr & kParamBit) {
          uint32_t offset = addr & ~kParamBit;
          report_->check(offset >= kExpOffset && offset < kExpOffset + 256 && (offset & 7) == 0,
                         "parameter read at 0x%x", offset);
          ++table_reads_;
        } else {
          int row = 0;
          int beat = 0;
          report_->check(table_reads_ == kTableWords, "row read before the table was read");
          if (report_->check(is_source_beat(addr, &row, &beat), "read of 0x%x outside the rows", addr)) {
            int count = ++reads_[addr];
            report_->check(count == 1, "row %d beat %d read %d times", row, beat, count);
            if (step_.in_place()) {
              auto it = expected_.find(addr);
              report_->check(it == expected_.end() || !it->second.written,
                             "row %d beat %d read after it was written", row, beat);
            }
          }
          if (step_reads_ == step_.poison_read) {
            poison = true;
            poisoned_ = true;
          }
          ++step_reads_;
        }
        uint64_t due = now + kReadLatency + extra_fixed_;
        if (extra_delay_) {
          due += rng_.below(extra_delay_ + 1);
          if (!responses_.empty()) due = std::max(due, responses_.back().cycle + 1);
          if (due > now + kReadLatency) ++coverage_.delayed_responses;
        }
        responses_.push_back({due, addr, poison});
      } else {
        ++writes_seen_;
        uint32_t strb = dut_->smx_req_wstrb;
        if (report_->check(active_, "write to 0x%x with no step", addr) &&
            report_->check(!(addr & kParamBit), "write to the parameter store at 0x%x", addr)) {
          auto it = expected_.find(addr);
          if (report_->check(it != expected_.end(), "write to 0x%x, which is no output beat", addr)) {
            Expected& e = it->second;
            report_->check(!e.written, "beat 0x%x written twice", addr);
            report_->check(strb == e.strb, "row %d at 0x%x: strobes 0x%08x, expected 0x%08x", e.row,
                           addr, strb, e.strb);
            if (step_.in_place()) {
              report_->check(reads_.count(addr) == 1, "row %d beat 0x%x written before it was read",
                             e.row, addr);
            }
            if (!poisoned_) {
              for (int i = 0; i < kBeat; ++i) {
                if (!((e.strb >> i) & 1)) continue;
                uint8_t got = static_cast<uint8_t>(dut_->smx_req_wdata[i / 4] >> (8 * (i % 4)));
                if (!report_->check(got == e.data[i], "step %d row %d key %d: P 0x%02x, expected 0x%02x",
                                    step_.id, e.row, static_cast<int>((addr - step_.dst) % step_.dst_pitch) + i,
                                    got, e.data[i]))
                  break;
              }
            }
            e.written = true;
            if (row_first_write_.find(e.row) == row_first_write_.end()) row_first_write_[e.row] = now;
          }
        }
        for (int i = 0; i < kBeat; ++i) {
          if ((strb >> i) & 1)
            mem_[(addr + i) & (kSpadBytes - 1)] = static_cast<uint8_t>(dut_->smx_req_wdata[i / 4] >> (8 * (i % 4)));
        }
        uint64_t due = now + wack_min_ + rng_.below(wack_spread_ + 1);
        if (!wacks_.empty()) due = std::max(due, wacks_.back() + 1);
        wacks_.push_back(due);
      }
    }

    // completion
    if (dut_->sx_done) {
      if (report_->check(active_, "sx_done with no step held")) {
        report_->check(!poisoned_, "step %d done after a poisoned response", step_.id);
        report_->check(wacks_.empty(), "step %d done with %zu writes unacknowledged", step_.id,
                       wacks_.size());
        for (const auto& [addr, e] : expected_) {
          if (!report_->check(e.written, "step %d done without row %d beat 0x%x", step_.id, e.row, addr))
            break;
        }
        report_->check(static_cast<int>(reads_.size()) == step_.rows * step_.beats(),
                       "step %d read %zu beats of %d", step_.id, reads_.size(), step_.rows * step_.beats());
        for (uint32_t r = 0; r < static_cast<uint32_t>(step_.rows); ++r) {
          uint32_t base = step_.dst + r * step_.dst_pitch;
          if (!report_->check(std::equal(mem_.begin() + base, mem_.begin() + base + step_.dst_pitch,
                                         gold_.begin() + base),
                              "step %d row %u differs from the expected image", step_.id, r))
            break;
        }
        active_ = false;
        done_cycle_ = now;
        ++steps_done_;
      }
    }
  }

  VerilatedContext* context_;
  Dut* dut_;
  smn::Report* report_;
  smn::Bench<Dut> bench_;
  smn::Random rng_;
  std::vector<uint8_t> mem_;
  std::vector<uint8_t> gold_;
  std::vector<uint8_t> param_;
  std::vector<bool> mask_;
  uint64_t debug_ = 0;

  std::deque<Step> queue_;
  Step step_;
  bool active_ = false;
  bool poisoned_ = false;
  bool idle_seen_ = false;
  std::map<uint32_t, Expected> expected_;
  std::map<uint32_t, int> reads_;
  int table_reads_ = 0;
  int step_reads_ = 0;
  std::map<int, uint64_t> row_first_write_;
  uint64_t accept_cycle_ = 0;
  uint64_t done_cycle_ = 0;
  uint64_t last_activity_ = 0;
  int steps_done_ = 0;
  uint64_t writes_seen_ = 0;
  uint64_t reads_seen_ = 0;

  std::deque<Response> responses_;
  std::deque<uint64_t> wacks_;
  unsigned ready_ = 100;
  unsigned wack_min_ = 2;
  unsigned wack_spread_ = 0;
  unsigned refused_ = 0;
  bool buffered_ = false;
  bool ready_reg_ = false;
  unsigned long_stall_ = 0;
  unsigned extra_delay_ = 0;
  unsigned extra_fixed_ = 0;
  int stall_left_ = 0;
  Coverage coverage_;
};

// step generation

int next_id = 0;

Step make_step(smn::Random& rng, int keys, int rows, bool in_place) {
  Step s;
  s.id = next_id++;
  s.keys = keys;
  s.rows = rows;
  uint32_t row_bytes = (keys + kBeat - 1) / kBeat * kBeat;
  s.src_pitch = row_bytes + kBeat * rng.below(3);
  s.dst_pitch = in_place ? s.src_pitch : row_bytes + kBeat * rng.below(3);
  uint32_t src_span = s.src_pitch * rows;
  uint32_t dst_span = s.dst_pitch * rows;
  s.src = kActBase + kBeat * rng.below((kSrcTop - kActBase - src_span) / kBeat + 1);
  s.dst = in_place ? s.src : kSrcTop + kBeat * rng.below((kDstTop - kSrcTop - dst_span) / kBeat + 1);
  s.pattern = static_cast<Pattern>(rng.below(kPatterns));
  return s;
}

std::vector<bool> first_keys(int count) {
  std::vector<bool> mask(kMaxKeys, false);
  for (int j = 0; j < count; ++j) mask[j] = true;
  return mask;
}

std::vector<bool> one_key(int key) {
  std::vector<bool> mask(kMaxKeys, false);
  mask[key] = true;
  return mask;
}

// scenarios

void test_rows(Harness& h, smn::Report& report) {
  const unsigned readies[] = {100, 70, 40};
  for (unsigned ready : readies) {
    for (int round = 0; round < 12 && h.running(); ++round) {
      h.set_port(ready, 2 + h.rng().below(4), h.rng().below(12));
      if (round % 4 == 3)
        h.set_mask(one_key(static_cast<int>(h.rng().below(8))));
      else
        h.set_mask_random(30 + h.rng().below(71), 8);
      // back-to-back steps, the next one presented while the last runs
      int steps = 1 + static_cast<int>(h.rng().below(4));
      for (int i = 0; i < steps; ++i) {
        int keys = 8 + static_cast<int>(h.rng().below(kMaxKeys - 7));
        Step s = make_step(h.rng(), keys, 1 + static_cast<int>(h.rng().below(24)), h.rng().chance(50));
        s.new_table = h.rng().chance(40);
        s.table = static_cast<Table>(h.rng().below(kTables));
        h.queue(s);
      }
      h.drain(400000);
    }
  }
  const Coverage& c = h.coverage();
  report.check(c.in_place_steps > 0 && c.out_of_place_steps > 0, "in place or out of place not run");
  report.check(c.partial_beats > 0 && c.saturated > 0 && c.stalls > 0,
               "partial beats %" PRIu64 ", saturated rows %" PRIu64 ", stalls %" PRIu64, c.partial_beats,
               c.saturated, c.stalls);
}

void test_keys(Harness& h, smn::Report& report) {
  h.set_port(100, 2, 3);
  // every key count up to 512 with one valid key, all valid and a random mask
  for (int keys = 8; keys <= kMaxKeys && h.running(); ++keys) {
    for (int kind = 0; kind < 3 && h.running(); ++kind) {
      if (kind == 0)
        h.set_mask(one_key(static_cast<int>(h.rng().below(keys))));
      else if (kind == 1)
        h.set_mask(first_keys(keys));
      else
        h.set_mask_random(50, keys);
      Step s = make_step(h.rng(), keys, 1 + static_cast<int>(h.rng().below(3)), h.rng().chance(50));
      h.queue(s);
      h.drain(100000);
    }
  }
  // every count of valid keys at 512, from one up
  std::vector<int> order(kMaxKeys);
  for (int count = 1; count <= kMaxKeys && h.running(); ++count) {
    std::vector<bool> mask(kMaxKeys, false);
    for (int j = 0; j < kMaxKeys; ++j) order[j] = j;
    for (int j = 0; j < count; ++j) {
      int pick = j + static_cast<int>(h.rng().below(kMaxKeys - j));
      std::swap(order[j], order[pick]);
      mask[order[j]] = true;
    }
    h.set_mask(mask);
    h.queue(make_step(h.rng(), kMaxKeys, 2, h.rng().chance(50)));
    h.drain(100000);
  }
  report.check(h.coverage().one_valid >= 505 && h.coverage().all_valid >= 505, "key counts not all run");
}

void test_equal(Harness& h, smn::Report& report) {
  h.set_port(80, 2, 6);
  const Table tables[] = {kDecay, kZeroHead, kRandom, kSparse};
  for (Table table : tables) {
    for (int round = 0; round < 8 && h.running(); ++round) {
      if (round % 2)
        h.set_mask(first_keys(kMaxKeys));
      else
        h.set_mask_random(40, 64);
      int keys = 8 + static_cast<int>(h.rng().below(kMaxKeys - 7));
      Step s = make_step(h.rng(), keys, 1 + static_cast<int>(h.rng().below(8)), h.rng().chance(50));
      s.pattern = round < 6 ? kEqual : kExtremes;
      s.new_table = true;
      s.table = table;
      h.queue(s);
      h.drain(100000);
    }
  }
  const Coverage& c = h.coverage();
  report.check(c.equal_rows > 0 && c.zero_sums > 0, "no row of equal scores or with a zero sum");
}

void test_stall(Harness& h, smn::Report& report) {
  for (int round = 0; round < 16 && h.running(); ++round) {
    h.set_port(10 + h.rng().below(50), 1 + h.rng().below(8), h.rng().chance(50) ? 40 : 3);
    h.set_mask_random(60, 8);
    for (int i = 0; i < 2; ++i) {
      Step s = make_step(h.rng(), 8 + static_cast<int>(h.rng().below(kMaxKeys - 7)),
                         1 + static_cast<int>(h.rng().below(16)), round % 2 == 0);
      h.queue(s);
    }
    h.drain(800000);
  }
  report.check(h.coverage().stalls > 1000, "only %" PRIu64 " stalls", h.coverage().stalls);
}

// a clean step after a disturbance must compute every row again
void clean_step(Harness& h, smn::Report& report, bool in_place) {
  h.set_port(70, 2, 6);
  Step s = make_step(h.rng(), 8 + static_cast<int>(h.rng().below(kMaxKeys - 7)), 6, in_place);
  h.queue(s);
  int before = h.steps_done();
  h.drain(200000);
  report.check(h.steps_done() == before + 1, "the clean step after a disturbance did not finish");
}

void test_abort(Harness& h, smn::Report& report) {
  int aborted = 0;
  for (int round = 0; round < 24 && h.running(); ++round) {
    h.set_port(50 + h.rng().below(51), 2, h.rng().below(20));
    h.set_mask_random(70, 8);
    Step s = make_step(h.rng(), 8 + static_cast<int>(h.rng().below(kMaxKeys - 7)),
                       2 + static_cast<int>(h.rng().below(30)), round % 2 == 0);
    h.queue(s);
    // abort while the table is read, or anywhere in the step, whose length
    // is about 70 cycles and two per beat at a port that is often ready
    uint32_t length = 70 + 2 * s.rows * std::max(1, s.beats());
    uint64_t delay = round % 3 == 0 ? 1 + h.rng().below(30) : 30 + h.rng().below(length);
    h.run_until([&]() { return h.active(); }, 10000, "step taken");
    h.run(delay);
    bool was_active = h.active();
    int done_before = h.steps_done();

    // every other round the next step waits on the port through the abort
    bool waiting = round % 2 == 1;
    if (waiting) {
      h.queue(make_step(h.rng(), 8 + static_cast<int>(h.rng().below(kMaxKeys - 7)), 4, round % 4 == 1));
    }
    h.abort_for(1 + h.rng().below(3));
    if (was_active) ++aborted;
    h.run_until([&]() { return h.idle_now(); }, 5000, "idle after the abort");
    report.check(h.steps_done() == done_before, "sx_done after an abort");
    if (waiting) {
      h.drain(200000);
      report.check(h.steps_done() == done_before + 1, "the step presented during the abort did not finish");
    }
    clean_step(h, report, round % 4 < 2);
  }
  const Coverage& c = h.coverage();
  std::printf("%d of 24 aborts hit a held step, %" PRIu64 " responses and %" PRIu64
              " acknowledgements arrived after one\n",
              aborted, c.late_responses, c.late_wacks);
  report.check(aborted >= 16, "only %d steps aborted while held", aborted);
  report.check(c.late_responses > 0 && c.late_wacks > 0,
               "%" PRIu64 " responses and %" PRIu64 " acknowledgements arrived after an abort",
               c.late_responses, c.late_wacks);
}

void test_reset(Harness& h, smn::Report& report) {
  int reset_active = 0;
  for (int round = 0; round < 12 && h.running(); ++round) {
    h.set_port(60 + h.rng().below(41), 2, h.rng().below(10));
    h.set_mask_random(70, 8);
    Step s = make_step(h.rng(), 8 + static_cast<int>(h.rng().below(kMaxKeys - 7)),
                       2 + static_cast<int>(h.rng().below(30)), round % 2 == 0);
    h.queue(s);
    h.run_until([&]() { return h.active(); }, 10000, "step taken");
    h.run(5 + h.rng().below(60 + 2 * s.rows * s.beats()));
    if (h.active()) ++reset_active;
    int done_before = h.steps_done();
    h.reset_midway(1 + h.rng().below(4));
    h.run(2);
    report.check(h.idle_now(), "not idle right after a reset");
    report.check(h.steps_done() == done_before, "sx_done after a reset");
    clean_step(h, report, round % 4 < 2);
  }
  std::printf("%d of 12 resets hit a held step\n", reset_active);
  report.check(reset_active >= 8, "only %d resets hit a held step", reset_active);
}

void test_poison(Harness& h, smn::Report& report) {
  for (int round = 0; round < 12 && h.running(); ++round) {
    h.set_port(60 + h.rng().below(41), 2, h.rng().below(10));
    h.set_mask_random(70, 8);
    Step s = make_step(h.rng(), 8 + static_cast<int>(h.rng().below(kMaxKeys - 7)),
                       1 + static_cast<int>(h.rng().below(12)), round % 2 == 0);
    s.poison_read = static_cast<int>(h.rng().below(s.rows * s.beats()));
    h.queue(s);
    int done_before = h.steps_done();
    h.run_until([&]() { return h.active(); }, 10000, "step taken");

    // the unit runs the step out and then holds it, never idle, until the abort
    h.run_until([&]() { return h.cycle() > h.last_activity() + 300; }, 200000, "quiet after poison");
    report.check(h.steps_done() == done_before, "sx_done for a poisoned step");
    report.check(h.poisoned_held(), "poisoned step not held");
    report.check(!h.idle_now(), "idle while holding a poisoned step");
    h.abort_for(1 + h.rng().below(2));
    h.run_until([&]() { return h.idle_now(); }, 5000, "idle after the abort");
    report.check(h.steps_done() == done_before, "sx_done after the abort");
    clean_step(h, report, round % 4 < 2);
  }
}

void test_throughput(Harness& h, smn::Report& report) {
  const int sizes[] = {64, 128, 512};
  h.set_port(100, 4, 0);
  h.set_mask(first_keys(kMaxKeys));
  for (int keys : sizes) {
    if (!h.running()) break;
    Step s = make_step(h.rng(), keys, 512, false);
    s.src_pitch = s.dst_pitch = keys;
    s.src = kActBase;
    s.dst = kSrcTop;
    h.queue(s);
    h.drain(100000);
    if (!h.running()) break;
    double whole = static_cast<double>(h.done_cycle() - h.accept_cycle()) / 512;
    double steady = static_cast<double>(h.row_write_cycle(447) - h.row_write_cycle(63)) / 384;
    std::printf("keys %d: %.3f cycles per row over the step, %.3f between rows 63 and 447\n", keys,
                whole, steady);
    if (keys == 64) {
      report.check(whole <= 8.0, "%.3f cycles per row at 64 keys, more than 8", whole);
    }
  }
}

// a port with a request buffer: registered ready, stalls that ignore valid
// and responses later than the minimum, with aborts and poison on the way
void test_buffered(Harness& h, smn::Report& report) {
  for (int round = 0; round < 40 && h.running(); ++round) {
    unsigned extra = round % 4 == 0 ? 40 : h.rng().below(12);
    h.set_port(30 + h.rng().below(71), 1 + h.rng().below(6), h.rng().below(20));
    h.set_buffered(h.rng().chance(50) ? 4 : 0, extra);
    h.set_mask_random(30 + h.rng().below(71), 8);
    int kind = round % 5;
    if (kind < 2) {
      int steps = 1 + static_cast<int>(h.rng().below(3));
      for (int i = 0; i < steps; ++i) {
        Step s = make_step(h.rng(), 8 + static_cast<int>(h.rng().below(kMaxKeys - 7)),
                           1 + static_cast<int>(h.rng().below(16)), h.rng().chance(50));
        s.new_table = h.rng().chance(40);
        s.table = static_cast<Table>(h.rng().below(kTables));
        h.queue(s);
      }
      h.drain(800000);
      continue;
    }
    Step s = make_step(h.rng(), 8 + static_cast<int>(h.rng().below(kMaxKeys - 7)),
                       2 + static_cast<int>(h.rng().below(20)), h.rng().chance(50));
    int done_before = h.steps_done();
    if (kind == 4) {
      s.poison_read = static_cast<int>(h.rng().below(s.rows * s.beats()));
      h.queue(s);
      h.run_until([&]() { return h.active(); }, 10000, "step taken");
      h.run_until([&]() { return h.cycle() > h.last_activity() + 400; }, 400000, "quiet after poison");
      report.check(h.poisoned_held() && !h.idle_now(), "poisoned step not held");
      h.abort_for(1 + h.rng().below(2));
    } else {
      // abort during the table or in the rows, with reads in flight
      h.queue(s);
      h.run_until([&]() { return h.active(); }, 10000, "step taken");
      h.run(kind == 2 ? 1 + h.rng().below(40) : 40 + h.rng().below(3 * s.rows * s.beats() + 40));
      done_before = h.steps_done();
      h.abort_for(1 + h.rng().below(3));
    }
    h.run_until([&]() { return h.idle_now(); }, 5000, "idle after the abort");
    report.check(h.steps_done() == done_before, "sx_done for an aborted step");
    Step clean = make_step(h.rng(), 8 + static_cast<int>(h.rng().below(kMaxKeys - 7)), 6, h.rng().chance(50));
    h.queue(clean);
    h.drain(400000);
    report.check(h.steps_done() == done_before + 1, "the clean step after an abort did not finish");
  }

  // rate with responses a fixed number of cycles late
  const unsigned extras[] = {3, 8};
  h.set_mask(first_keys(kMaxKeys));
  for (unsigned extra : extras) {
    if (!h.running()) break;
    h.set_port(100, 4, 0);
    h.set_buffered(0, 0);
    h.set_extra_fixed(extra);
    Step s = make_step(h.rng(), 64, 512, false);
    s.src_pitch = s.dst_pitch = 64;
    s.src = kActBase;
    s.dst = kSrcTop;
    h.queue(s);
    h.drain(100000);
    if (!h.running()) break;
    double whole = static_cast<double>(h.done_cycle() - h.accept_cycle()) / 512;
    std::printf("keys 64, responses %u cycles late: %.3f cycles per row\n", extra, whole);
    report.check(whole <= 8.0, "%.3f cycles per row at 64 keys with responses %u cycles late", whole, extra);
  }
  h.set_extra_fixed(0);

  const Coverage& c = h.coverage();
  std::printf("%" PRIu64 " responses delayed, %" PRIu64 " dropped after an abort had ended\n",
              c.delayed_responses, c.dropped_after_abort);
  report.check(c.stalls > 1000 && c.delayed_responses > 1000 && c.dropped_after_abort > 0,
               "stalls %" PRIu64 ", delayed responses %" PRIu64 ", responses after an abort %" PRIu64, c.stalls,
               c.delayed_responses, c.dropped_after_abort);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  auto dut = std::make_unique<Dut>(context.get());
  smn::Report report(context.get(), "softmax_rows");
  Harness h(context.get(), dut.get(), &report);

#if VM_TRACE
  if (smn::plusarg_u64(context.get(), "trace", 0)) h.trace("softmax.vcd");
#endif
  h.reset(4);
  std::string name = report.name();
  if (name == "softmax_rows") {
    test_rows(h, report);
  } else if (name == "softmax_keys") {
    test_keys(h, report);
  } else if (name == "softmax_equal") {
    test_equal(h, report);
  } else if (name == "softmax_stall") {
    test_stall(h, report);
  } else if (name == "softmax_abort") {
    test_abort(h, report);
  } else if (name == "softmax_reset") {
    test_reset(h, report);
  } else if (name == "softmax_poison") {
    test_poison(h, report);
  } else if (name == "softmax_buffered") {
    test_buffered(h, report);
  } else if (name == "softmax_throughput") {
    test_throughput(h, report);
  } else {
    report.fail("unknown test %s", name.c_str());
  }
  const Coverage& c = h.coverage();
  std::printf("%d steps, %" PRIu64 " rows, %" PRIu64 " reads, %" PRIu64 " writes, %" PRIu64
              " stalls, %" PRIu64 " zero sums, %" PRIu64 " saturated rows, %" PRIu64
              " rows of equal scores, %" PRIu64 " cycles, %" PRIu64 " checks\n",
              h.steps_done(), c.rows, h.reads_seen(), h.writes_seen(), c.stalls, c.zero_sums,
              c.saturated, c.equal_rows, h.cycle(), report.checks());
  dut->final();
#if VM_TRACE
  if (h.trace_) h.trace_->close();
#endif
  return report.finish();
}
