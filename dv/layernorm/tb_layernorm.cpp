#include <algorithm>
#include <array>
#include <cstring>
#include <deque>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "../model/smn_arith.h"
#include "Vsmn_layernorm.h"
#include "smn_norm_ties.h"
#include "smn_tb.h"

namespace {

using Dut = Vsmn_layernorm;

// the simulator renames the port abort, which is also a C library function
#define abort_port __SYM__abort

constexpr int kChunk = 64;
constexpr int kLatency = 5;
constexpr uint32_t kParamBit = 1u << 20;
constexpr uint32_t kActBytes = 1u << 20;
constexpr uint32_t kGroupBytes = 1u << 17;
constexpr uint32_t kParamBytes = 16384;
constexpr uint32_t kParamFree = 0x200;
constexpr int kMaxStall = 31;

using Chunk = std::array<uint8_t, kChunk>;

struct Step {
  uint32_t src = 0;
  uint32_t dst = 0;
  uint32_t src_pitch = 0;
  uint32_t dst_pitch = 0;
  int rows = 1;
  int hidden = 64;
  uint32_t gamma = kParamFree;
  uint32_t beta = kParamFree + 1024;
  int shift = 0;
};

// row contents
enum RowKind {
  kUniform,
  kNarrow,
  kConstant,
  kExtremes,
  kOutlier,
  kAllLow,
  kAllHigh,
  kAlternate,
  kRowKinds
};

struct Active {
  Step step;
  std::vector<std::vector<int8_t>> expect;
  std::set<uint32_t> written;
  int writes = 0;
  uint64_t accept_cycle = 0;
  std::vector<uint64_t> write_cycles;
};

struct Response {
  uint64_t cycle;
  Chunk data;
  bool poison;
};

class Harness {
 public:
  Harness(VerilatedContext* context, Dut* dut, smn::Report* report)
      : dut_(dut),
        report_(report),
        bench_(context, dut, report, 30000000),
        rng_(report->seed()),
        memory_(kActBytes),
        param_(kParamBytes) {
    for (auto& byte : memory_) byte = static_cast<uint8_t>(rng_.next());
    for (auto& byte : param_) byte = static_cast<uint8_t>(rng_.next());
    dut_->abort_port = 0;
    dut_->ln_valid = 0;
    dut_->lnm_req_ready = 0;
    dut_->lnm_rsp_valid = 0;
    dut_->lnm_rsp_poison = 0;
    dut_->lnm_wack = 0;
    clear_step_inputs();
  }

  smn::Bench<Dut>& bench() { return bench_; }
  smn::Random& rng() { return rng_; }
  smn::Report& report() { return *report_; }

  // port behaviour
  int ready_percent = 100;
  int long_stall_percent = 0;
  int ack_min = 1;
  int ack_max = 1;
  bool abort_level = false;
  // cycles a response may come back past the minimum, at random or always
  int extra_delay = 0;
  int extra_fixed = 0;

  // an engine reset also empties the scratchpad's pipelines
  void reset(unsigned cycles) {
    dut_->rst_n = 0;
    responses_.clear();
    acks_.clear();
    for (unsigned i = 0; i < cycles; ++i) cycle();
    dut_->rst_n = 1;
    active_.reset();
    pending_.reset();
    dut_->ln_valid = 0;
    writes_total_ = 0;
    acks_total_ = 0;
  }

  uint32_t chunks(const Step& step) const { return static_cast<uint32_t>(step.hidden / kChunk); }

  // the byte a request at addr sees at index i, lanes wrapping inside the group
  static uint32_t byte_address(uint32_t addr, int i) {
    uint32_t group = addr & ~(kGroupBytes - 1) & (kActBytes - 1);
    return group | ((addr + static_cast<uint32_t>(i)) & (kGroupBytes - 1));
  }

  Chunk read_chunk(uint32_t addr) const {
    Chunk data{};
    for (int i = 0; i < kChunk; ++i) data[i] = memory_[byte_address(addr, i)];
    return data;
  }

  void write_chunk(std::vector<uint8_t>& image, uint32_t addr, const Chunk& data) const {
    for (int i = 0; i < kChunk; ++i) image[byte_address(addr, i)] = data[i];
  }

  std::vector<uint8_t>& memory() { return memory_; }
  std::vector<uint8_t>& param() { return param_; }

  // row and parameter contents
  void fill_row(const Step& step, int row, RowKind kind) {
    std::vector<int8_t> values(step.hidden);
    int8_t constant = static_cast<int8_t>(rng_.next());
    int centre = static_cast<int>(static_cast<int8_t>(rng_.next()));
    int spread = 1 + static_cast<int>(rng_.below(4));
    int outlier = static_cast<int>(rng_.below(step.hidden));
    for (int k = 0; k < step.hidden; ++k) {
      int v = 0;
      switch (kind) {
        case kUniform:
          v = static_cast<int8_t>(rng_.next());
          break;
        case kNarrow:
          v = std::clamp(centre + static_cast<int>(rng_.below(2 * spread + 1)) - spread, -128, 127);
          break;
        case kConstant:
          v = constant;
          break;
        case kExtremes:
          v = rng_.chance(50) ? -128 : 127;
          break;
        case kOutlier:
          v = (k == outlier) ? (constant < 0 ? 127 : -128) : constant;
          break;
        case kAllLow:
          v = -128;
          break;
        case kAllHigh:
          v = 127;
          break;
        default:
          v = (k & 1) ? 127 : -128;
          break;
      }
      values[k] = static_cast<int8_t>(v);
    }
    write_row(step, row, values);
  }

  void write_row(const Step& step, int row, const std::vector<int8_t>& values) {
    for (int c = 0; c < step.hidden / kChunk; ++c) {
      uint32_t addr = step.src + static_cast<uint32_t>(row) * step.src_pitch + c * kChunk;
      for (int i = 0; i < kChunk; ++i) memory_[byte_address(addr, i)] = static_cast<uint8_t>(values[c * kChunk + i]);
    }
  }

  void write_params(const Step& step, const std::vector<int8_t>& gamma, const std::vector<int8_t>& beta) {
    for (int k = 0; k < step.hidden; ++k) {
      param_[step.gamma + k] = static_cast<uint8_t>(gamma[k]);
      param_[step.beta + k] = static_cast<uint8_t>(beta[k]);
    }
  }

  void fill_params(const Step& step, int style) {
    for (int k = 0; k < step.hidden; ++k) {
      int8_t gamma = static_cast<int8_t>(rng_.next());
      int8_t beta = static_cast<int8_t>(rng_.next());
      if (style == 1) {
        gamma = rng_.chance(50) ? -128 : 127;
        beta = rng_.chance(50) ? -128 : 127;
      } else if (style == 2) {
        gamma = 1;
        beta = 0;
      }
      param_[step.gamma + k] = static_cast<uint8_t>(gamma);
      param_[step.beta + k] = static_cast<uint8_t>(beta);
    }
  }

  // a step with random placement, in place or not
  Step random_step(int hidden, int rows, bool in_place) { return random_step(hidden, rows, in_place, 0, 1); }

  // sources in part of the lower half, destinations in the same part of the
  // upper half
  Step random_step(int hidden, int rows, bool in_place, uint32_t part, uint32_t parts) {
    Step step;
    step.hidden = hidden;
    step.rows = rows;
    step.shift = static_cast<int>(rng_.below(64));
    if (rng_.chance(70)) step.shift = 24 + static_cast<int>(rng_.below(14));
    uint32_t param_slots = (kParamBytes - kParamFree) / 32;
    do {
      step.gamma = kParamFree + 32 * rng_.below(param_slots);
      step.beta = kParamFree + 32 * rng_.below(param_slots);
    } while (step.gamma + hidden > kParamBytes || step.beta + hidden > kParamBytes ||
             (step.gamma < step.beta + hidden && step.beta < step.gamma + hidden));
    step.src_pitch = hidden + 32 * rng_.below(4);
    if (rng_.chance(30)) step.src_pitch = hidden;
    uint32_t span = step.src_pitch * (rows - 1) + hidden;
    uint32_t half = kActBytes / 2;
    uint32_t size = half / parts;
    if (span > size) report_->fail("a step of %d rows of %d does not fit its region", rows, hidden);
    step.src = part * size + 32 * rng_.below((size - span) / 32 + 1);
    if (in_place) {
      step.dst = step.src;
      step.dst_pitch = step.src_pitch;
    } else {
      step.dst_pitch = hidden + 32 * rng_.below(4);
      uint32_t dst_span = step.dst_pitch * (rows - 1) + hidden;
      if (dst_span > size) report_->fail("a step of %d rows of %d does not fit its region", rows, hidden);
      step.dst = half + part * size + 32 * rng_.below((size - dst_span) / 32 + 1);
    }
    return step;
  }

  // expected rows from the reference arithmetic, on the memory as it is now
  Active expect(const Step& step) {
    Active active;
    active.step = step;
    std::vector<int8_t> gamma(step.hidden);
    std::vector<int8_t> beta(step.hidden);
    for (int k = 0; k < step.hidden; ++k) {
      gamma[k] = static_cast<int8_t>(param_[step.gamma + k]);
      beta[k] = static_cast<int8_t>(param_[step.beta + k]);
    }
    for (int row = 0; row < step.rows; ++row) {
      std::vector<int8_t> x(step.hidden);
      for (int c = 0; c < step.hidden / kChunk; ++c) {
        Chunk data = read_chunk(step.src + static_cast<uint32_t>(row) * step.src_pitch + c * kChunk);
        for (int i = 0; i < kChunk; ++i) x[c * kChunk + i] = static_cast<int8_t>(data[i]);
      }
      active.expect.push_back(smn::layernorm_row(x, gamma, beta, static_cast<unsigned>(step.shift)));
    }
    return active;
  }

  // presents a step; its expected rows are taken from the memory as it is
  // when the unit takes it, after every earlier step has finished
  void submit(const Step& step) {
    pending_ = std::make_unique<Active>();
    pending_->step = step;
    dut_->ln_valid = 1;
    dut_->ln_src_addr = step.src;
    dut_->ln_dst_addr = step.dst;
    dut_->ln_src_pitch = step.src_pitch;
    dut_->ln_dst_pitch = step.dst_pitch;
    dut_->ln_rows = static_cast<uint32_t>(step.rows);
    dut_->ln_hidden = static_cast<uint32_t>(step.hidden);
    dut_->ln_gamma = step.gamma;
    dut_->ln_beta = step.beta;
    dut_->ln_shift = static_cast<uint32_t>(step.shift);
  }

  uint64_t done_count() const { return done_count_; }
  uint64_t delayed_responses() const { return delayed_responses_; }
  uint64_t late_responses() const { return late_responses_; }
  const Active* last_done() const { return last_done_.get(); }

  // the poison flag goes on the nth read response from now, counting from 0
  void poison_after(int reads) {
    poison_countdown_ = reads;
    poison_sent_ = false;
  }
  bool poison_sent() const { return poison_sent_; }

  void cycle() {
    uint64_t now = bench_.cycle();

    // inputs
    dut_->abort_port = abort_level;
    bool ready = decide_ready();
    dut_->lnm_req_ready = ready;
    dut_->lnm_rsp_valid = 0;
    dut_->lnm_rsp_poison = 0;
    for (int w = 0; w < 16; ++w) dut_->lnm_rsp_data[w] = static_cast<uint32_t>(rng_.next());
    if (!responses_.empty() && responses_.front().cycle == now) {
      const Response& rsp = responses_.front();
      if (!active_ && !abort_level) ++late_responses_;
      dut_->lnm_rsp_valid = 1;
      dut_->lnm_rsp_poison = rsp.poison;
      for (int w = 0; w < 16; ++w) {
        dut_->lnm_rsp_data[w] = rsp.data[4 * w] | (rsp.data[4 * w + 1] << 8) |
                                (rsp.data[4 * w + 2] << 16) |
                                (static_cast<uint32_t>(rsp.data[4 * w + 3]) << 24);
      }
      responses_.pop_front();
    }
    dut_->lnm_wack = 0;
    if (!acks_.empty() && acks_.front() == now) {
      dut_->lnm_wack = 1;
      acks_.pop_front();
      ++acks_total_;
    }
    dut_->eval();

    // outputs
    if (dut_->rst_n) {
      if (dut_->lnm_req_valid && ready) request(now);
      if (dut_->ln_done) done(now);
      if (active_) {
        report_->check(!dut_->idle, "idle while a step is held at cycle %llu",
                       static_cast<unsigned long long>(now));
      }
      if (dut_->ln_valid && dut_->ln_ready) {
        if (!pending_) {
          report_->fail("a step was taken that was not submitted");
        } else {
          report_->check(!active_, "a step was taken while another was held");
          take(now);
          clear_step_inputs_later_ = true;
        }
      }
    }
    bench_.tick();
    if (clear_step_inputs_later_) {
      dut_->ln_valid = 0;
      clear_step_inputs();
      clear_step_inputs_later_ = false;
    }
  }

  void take(uint64_t now) {
    const Step step = pending_->step;
    active_ = std::make_unique<Active>(expect(step));
    pending_.reset();
    active_->accept_cycle = now;
    image_ = memory_;
    for (int row = 0; row < step.rows; ++row) {
      for (uint32_t c = 0; c < chunks(step); ++c) {
        Chunk data{};
        for (int i = 0; i < kChunk; ++i) data[i] = static_cast<uint8_t>(active_->expect[row][c * kChunk + i]);
        write_chunk(image_, step.dst + static_cast<uint32_t>(row) * step.dst_pitch + c * kChunk, data);
      }
    }
  }

  bool dut_idle() const { return dut_->idle; }
  bool dut_ready() const { return dut_->ln_ready; }

  // the held step is dropped by an abort
  void abort_for(int cycles) {
    abort_level = true;
    active_.reset();
    if (pending_) {
      pending_.reset();
      dut_->ln_valid = 0;
    }
    for (int i = 0; i < cycles && bench_.running(); ++i) {
      cycle();
      report_->check(!dut_->lnm_req_valid, "a request while abort is high");
    }
    abort_level = false;
  }

  // runs until the submitted step is done, failing after limit cycles
  bool run_step(uint64_t limit) {
    uint64_t before = done_count_;
    for (uint64_t i = 0; i < limit && bench_.running(); ++i) {
      cycle();
      if (done_count_ != before) return true;
    }
    if (bench_.running()) report_->fail("step not done within %llu cycles", static_cast<unsigned long long>(limit));
    return false;
  }

  bool wait_idle(uint64_t limit) {
    for (uint64_t i = 0; i < limit && bench_.running(); ++i) {
      cycle();
      if (dut_->idle && responses_.empty() && acks_.empty()) return true;
    }
    if (bench_.running()) report_->fail("not idle within %llu cycles", static_cast<unsigned long long>(limit));
    return false;
  }

  uint64_t step_limit(const Step& step) const {
    uint64_t chunks_total = static_cast<uint64_t>(step.rows) * (step.hidden / kChunk);
    uint64_t slow = 100 / std::max(1, ready_percent) + 1;
    return (chunks_total * 2 + step.hidden / 4 + 400) * slow * 4 + 40000;
  }

  // memory after the last finished step equals the expected image
  void check_image() {
    size_t mismatches = 0;
    size_t first = 0;
    for (size_t i = 0; i < kActBytes; ++i) {
      if (memory_[i] != image_[i]) {
        if (mismatches == 0) first = i;
        ++mismatches;
      }
    }
    report_->check(mismatches == 0, "%zu bytes of the scratchpad differ, first at 0x%zx", mismatches, first);
  }

 private:
  bool decide_ready() {
    if (stall_left_ > 0) {
      --stall_left_;
      return false;
    }
    if (long_stall_percent && rng_.chance(long_stall_percent)) {
      stall_left_ = static_cast<int>(rng_.below(kMaxStall));
      return false;
    }
    return rng_.chance(ready_percent);
  }

  void clear_step_inputs() {
    dut_->ln_src_addr = 0;
    dut_->ln_dst_addr = 0;
    dut_->ln_src_pitch = 0;
    dut_->ln_dst_pitch = 0;
    dut_->ln_rows = 0;
    dut_->ln_hidden = 0;
    dut_->ln_gamma = 0;
    dut_->ln_beta = 0;
    dut_->ln_shift = 0;
  }

  void request(uint64_t now) {
    uint32_t addr = dut_->lnm_req_addr;
    bool write = dut_->lnm_req_write;
    if (!active_) {
      report_->fail("request to 0x%x with no step held", addr);
      return;
    }
    Active& a = *active_;
    const Step& step = a.step;
    if (write) {
      report_->check(dut_->lnm_req_wstrb == ~0ull, "write to 0x%x without every strobe", addr);
      uint32_t offset = addr - step.dst;
      uint32_t row = offset / step.dst_pitch;
      uint32_t col = offset % step.dst_pitch;
      if (!report_->check(!(addr & kParamBit) && addr >= step.dst && row < static_cast<uint32_t>(step.rows) &&
                              col % kChunk == 0 && col < static_cast<uint32_t>(step.hidden),
                          "write to 0x%x outside the destination", addr)) {
        return;
      }
      report_->check(a.written.insert(addr).second, "second write to 0x%x", addr);
      Chunk data{};
      for (int i = 0; i < kChunk; ++i) data[i] = static_cast<uint8_t>(dut_->lnm_req_wdata[i / 4] >> (8 * (i % 4)));
      for (int i = 0; i < kChunk; ++i) {
        int8_t got = static_cast<int8_t>(data[i]);
        int8_t want = a.expect[row][col + i];
        if (got != want) {
          report_->fail("row %u element %u: got %d, expected %d (H=%d shift=%d)", row, col + i, got, want,
                        step.hidden, step.shift);
          break;
        }
      }
      write_chunk(memory_, addr, data);
      ++a.writes;
      ++writes_total_;
      a.write_cycles.push_back(now);
      uint64_t due = now + ack_min + rng_.below(static_cast<uint32_t>(ack_max - ack_min + 1));
      if (!acks_.empty()) due = std::max(due, acks_.back() + 1);
      acks_.push_back(due);
      return;
    }

    uint64_t due = now + kLatency + static_cast<uint64_t>(extra_fixed);
    if (extra_delay) {
      due += rng_.below(static_cast<uint32_t>(extra_delay + 1));
      if (!responses_.empty()) due = std::max(due, responses_.back().cycle + 1);
      if (due > now + kLatency) ++delayed_responses_;
    }
    Response rsp{due, {}, false};
    if (addr & kParamBit) {
      uint32_t offset = addr & (kParamBytes - 1);
      bool in_gamma = offset >= step.gamma && offset + 8 <= step.gamma + step.hidden;
      bool in_beta = offset >= step.beta && offset + 8 <= step.beta + step.hidden;
      report_->check((addr & 7) == 0 && (in_gamma || in_beta) && (addr >> 14) == (kParamBit >> 14),
                     "parameter read at 0x%x outside gamma and beta", addr);
      for (int i = 0; i < kChunk; ++i) rsp.data[i] = static_cast<uint8_t>(rng_.next());
      for (int i = 0; i < 8; ++i) rsp.data[i] = param_[(offset + i) & (kParamBytes - 1)];
    } else {
      uint32_t offset = addr - step.src;
      uint32_t row = offset / step.src_pitch;
      uint32_t col = offset % step.src_pitch;
      report_->check(addr >= step.src && row < static_cast<uint32_t>(step.rows) && col % kChunk == 0 &&
                         col < static_cast<uint32_t>(step.hidden),
                     "read at 0x%x outside the source", addr);
      report_->check(a.written.count(addr) == 0, "read at 0x%x after it was written", addr);
      rsp.data = read_chunk(addr);
    }
    if (poison_countdown_ == 0) {
      rsp.poison = true;
      poison_sent_ = true;
    }
    if (poison_countdown_ >= 0) --poison_countdown_;
    responses_.push_back(rsp);
  }

  void done(uint64_t now) {
    ++done_count_;
    if (!active_) {
      report_->fail("done with no step held at cycle %llu", static_cast<unsigned long long>(now));
      return;
    }
    Active& a = *active_;
    uint32_t want = static_cast<uint32_t>(a.step.rows) * chunks(a.step);
    report_->check(a.writes == static_cast<int>(want), "done after %d of %u writes", a.writes, want);
    report_->check(acks_total_ == writes_total_, "done before every write was acknowledged");
    report_->check(!poison_sent_, "done for a step with a poisoned response");
    last_done_ = std::move(active_);
  }

  Dut* dut_;
  smn::Report* report_;
  smn::Bench<Dut> bench_;
  smn::Random rng_;
  std::vector<uint8_t> memory_;
  std::vector<uint8_t> image_;
  std::vector<uint8_t> param_;
  std::deque<Response> responses_;
  std::deque<uint64_t> acks_;
  std::unique_ptr<Active> pending_;
  std::unique_ptr<Active> active_;
  std::unique_ptr<Active> last_done_;
  uint64_t writes_total_ = 0;
  uint64_t acks_total_ = 0;
  uint64_t done_count_ = 0;
  uint64_t delayed_responses_ = 0;
  uint64_t late_responses_ = 0;
  int stall_left_ = 0;
  int poison_countdown_ = -1;
  bool poison_sent_ = false;
  bool clear_step_inputs_later_ = false;
};

// one step with rows of the given kinds, run and checked
bool run_checked(Harness& h, const Step& step, const std::vector<RowKind>& kinds, int param_style) {
  for (int row = 0; row < step.rows; ++row) h.fill_row(step, row, kinds[row % kinds.size()]);
  h.fill_params(step, param_style);
  h.submit(step);
  if (!h.run_step(h.step_limit(step))) return false;
  h.check_image();
  return true;
}

std::vector<RowKind> random_kinds(smn::Random& rng, int count) {
  std::vector<RowKind> kinds;
  for (int i = 0; i < count; ++i) {
    kinds.push_back(rng.chance(60) ? kUniform : static_cast<RowKind>(rng.below(kRowKinds)));
  }
  return kinds;
}

// every hidden size, back to back, with random stalls
void scenario_hidden(Harness& h) {
  h.ready_percent = 70;
  h.ack_max = 6;
  for (int hidden = 64; hidden <= 1024 && h.bench().running(); hidden += 64) {
    int rows = 1 + static_cast<int>(h.rng().below(20));
    Step step = h.random_step(hidden, rows, hidden % 128 == 0);
    if (!run_checked(h, step, random_kinds(h.rng(), rows), 0)) return;
  }
}

// zero variance, extreme rows, extreme parameters and every kind of shift
void scenario_extremes(Harness& h) {
  h.ready_percent = 85;
  h.ack_max = 4;
  const int shifts[] = {0, 1, 2, 3, 16, 24, 28, 30, 31, 32, 36, 40, 44, 45, 46, 63};
  const int hiddens[] = {64, 128, 1024, 576};
  int index = 0;
  for (int hidden : hiddens) {
    for (int shift : shifts) {
      if (!h.bench().running()) return;
      Step step = h.random_step(hidden, 8 + static_cast<int>(h.rng().below(8)), (index & 1) != 0);
      step.shift = shift;
      std::vector<RowKind> kinds = {kConstant, kAllLow,  kAllHigh, kExtremes, kAlternate,
                                    kOutlier,  kNarrow,  kUniform};
      std::rotate(kinds.begin(), kinds.begin() + (index % kinds.size()), kinds.end());
      if (!run_checked(h, step, kinds, index % 3)) return;
      ++index;
    }
  }
}

// random steps, random port behaviour
void scenario_random(Harness& h, int steps, bool in_place_only) {
  for (int i = 0; i < steps && h.bench().running(); ++i) {
    h.ready_percent = 40 + static_cast<int>(h.rng().below(61));
    h.long_stall_percent = h.rng().chance(30) ? 2 : 0;
    h.ack_max = 1 + static_cast<int>(h.rng().below(12));
    int hidden = 64 * (1 + static_cast<int>(h.rng().below(16)));
    int rows = 1 + static_cast<int>(h.rng().below(hidden <= 256 ? 96 : 40));
    bool in_place = in_place_only || h.rng().chance(40);
    Step step = h.random_step(hidden, rows, in_place);
    if (!run_checked(h, step, random_kinds(h.rng(), rows), h.rng().chance(10) ? 1 : 0)) return;
    // a gap of a few cycles before the next step, or none
    int gap = h.rng().chance(50) ? 0 : static_cast<int>(h.rng().below(20));
    for (int g = 0; g < gap; ++g) h.cycle();
  }
}

// the next step waits at the port while the current one runs
void scenario_backtoback(Harness& h) {
  for (int i = 0; i < 30 && h.bench().running(); ++i) {
    h.ready_percent = h.rng().chance(50) ? 100 : 50 + static_cast<int>(h.rng().below(50));
    h.ack_max = 1 + static_cast<int>(h.rng().below(8));
    Step steps[2];
    for (int s = 0; s < 2; ++s) {
      int hidden = 64 * (1 + static_cast<int>(h.rng().below(16)));
      int rows = 1 + static_cast<int>(h.rng().below(hidden <= 256 ? 40 : 16));
      steps[s] = h.random_step(hidden, rows, h.rng().chance(40), static_cast<uint32_t>(s), 2);
      std::vector<RowKind> kinds = random_kinds(h.rng(), rows);
      for (int row = 0; row < rows; ++row) h.fill_row(steps[s], row, kinds[row % kinds.size()]);
    }
    h.fill_params(steps[0], 0);
    Step second = steps[1];
    second.gamma = steps[0].beta;
    second.beta = steps[0].gamma;
    if (second.gamma + second.hidden > 16384 || second.beta + second.hidden > 16384) {
      second.gamma = steps[0].gamma;
      second.beta = steps[0].beta;
    }
    // the first step's regions may still end past the store for a wider second step
    if (second.gamma + second.hidden > 16384 || second.beta + second.hidden > 16384) {
      second.gamma = steps[1].gamma;
      second.beta = steps[1].beta;
    }
    uint64_t done_before = h.done_count();
    h.submit(steps[0]);
    int wait = 1 + static_cast<int>(h.rng().below(60));
    for (int c = 0; c < wait && h.bench().running(); ++c) h.cycle();
    h.submit(second);
    uint64_t limit = h.step_limit(steps[0]) + h.step_limit(second);
    for (uint64_t c = 0; c < limit && h.bench().running() && h.done_count() < done_before + 2; ++c) h.cycle();
    if (!h.report().check(h.done_count() == done_before + 2, "two steps presented back to back gave %llu dones",
                          static_cast<unsigned long long>(h.done_count() - done_before))) {
      return;
    }
    h.check_image();
  }
}

// long stalls and slow acknowledgements
void scenario_stalls(Harness& h) {
  for (int i = 0; i < 12 && h.bench().running(); ++i) {
    h.ready_percent = 20 + static_cast<int>(h.rng().below(40));
    h.long_stall_percent = 5;
    h.ack_min = 1 + static_cast<int>(h.rng().below(10));
    h.ack_max = h.ack_min + static_cast<int>(h.rng().below(40));
    int hidden = 64 * (1 + static_cast<int>(h.rng().below(16)));
    int rows = 1 + static_cast<int>(h.rng().below(24));
    Step step = h.random_step(hidden, rows, h.rng().chance(50));
    if (!run_checked(h, step, random_kinds(h.rng(), rows), 0)) return;
  }
}

// abort at a random point of a step, then a clean step
void scenario_abort(Harness& h) {
  uint64_t aborted = 0;
  for (int i = 0; i < 40 && h.bench().running(); ++i) {
    h.ready_percent = h.rng().chance(50) ? 100 : 60;
    h.ack_max = 1 + static_cast<int>(h.rng().below(10));
    int hidden = 64 * (1 + static_cast<int>(h.rng().below(16)));
    int rows = 2 + static_cast<int>(h.rng().below(30));
    Step step = h.random_step(hidden, rows, h.rng().chance(50));
    for (int row = 0; row < rows; ++row) h.fill_row(step, row, kUniform);
    h.fill_params(step, 0);
    h.submit(step);
    uint64_t chunks_total = static_cast<uint64_t>(rows) * (hidden / kChunk);
    uint64_t until = h.rng().below(static_cast<uint32_t>(chunks_total * 2 + hidden / 4 + 60));
    if (i % 8 == 0) until = 0;
    uint64_t done_before = h.done_count();
    for (uint64_t c = 0; c < until && h.bench().running() && h.done_count() == done_before; ++c) h.cycle();
    if (h.done_count() != done_before) continue;
    ++aborted;
    h.abort_for(1 + static_cast<int>(h.rng().below(4)));
    if (!h.wait_idle(2000)) return;
    h.report().check(h.done_count() == done_before, "done for an aborted step");

    // the step after the abort runs clean; the aborted one may have
    // overwritten part of its destination, so the image is taken again
    Step clean = h.random_step(64 * (1 + static_cast<int>(h.rng().below(16))),
                               1 + static_cast<int>(h.rng().below(12)), h.rng().chance(50));
    if (!run_checked(h, clean, random_kinds(h.rng(), clean.rows), 0)) return;
  }
  h.report().check(aborted >= 20, "only %llu steps were aborted", static_cast<unsigned long long>(aborted));
}

// engine reset in the middle of a step, then a clean step
void scenario_reset(Harness& h) {
  for (int i = 0; i < 12 && h.bench().running(); ++i) {
    h.ready_percent = 80;
    h.ack_max = 5;
    int hidden = 64 * (1 + static_cast<int>(h.rng().below(16)));
    int rows = 2 + static_cast<int>(h.rng().below(20));
    Step step = h.random_step(hidden, rows, h.rng().chance(50));
    for (int row = 0; row < rows; ++row) h.fill_row(step, row, kUniform);
    h.fill_params(step, 0);
    h.submit(step);
    uint64_t chunks_total = static_cast<uint64_t>(rows) * (hidden / kChunk);
    uint64_t until = 1 + h.rng().below(static_cast<uint32_t>(chunks_total * 2 + hidden / 4 + 40));
    uint64_t done_before = h.done_count();
    for (uint64_t c = 0; c < until && h.bench().running() && h.done_count() == done_before; ++c) h.cycle();
    if (h.done_count() != done_before) continue;
    h.reset(1 + h.rng().below(4));

    // a done after the reset would find no step held
    for (int c = 0; c < 3; ++c) h.cycle();
    Step clean = h.random_step(64 * (1 + static_cast<int>(h.rng().below(16))),
                               1 + static_cast<int>(h.rng().below(12)), h.rng().chance(50));
    if (!run_checked(h, clean, random_kinds(h.rng(), clean.rows), 0)) return;
  }
}

// a poisoned response holds the step's completion until the abort
void scenario_poison(Harness& h) {
  for (int i = 0; i < 10 && h.bench().running(); ++i) {
    h.ready_percent = h.rng().chance(50) ? 100 : 70;
    h.ack_max = 3;
    int hidden = 64 * (1 + static_cast<int>(h.rng().below(16)));
    int rows = 1 + static_cast<int>(h.rng().below(16));
    Step step = h.random_step(hidden, rows, h.rng().chance(50));
    for (int row = 0; row < rows; ++row) h.fill_row(step, row, kUniform);
    h.fill_params(step, 0);
    int reads = hidden / 4 + rows * (hidden / kChunk);
    // the first case poisons a parameter word, the second the very last read
    int victim = static_cast<int>(h.rng().below(static_cast<uint32_t>(reads)));
    if (i == 0) victim = 0;
    if (i == 1) victim = reads - 1;
    h.poison_after(victim);
    uint64_t done_before = h.done_count();
    h.submit(step);
    uint64_t limit = h.step_limit(step);
    for (uint64_t c = 0; c < limit && h.bench().running(); ++c) h.cycle();
    h.report().check(h.poison_sent(), "the poisoned response was not sent");
    h.report().check(h.done_count() == done_before, "done after a poisoned response");
    h.report().check(!h.dut_idle() && !h.dut_ready(), "the poisoned step was dropped before the abort");
    h.abort_for(2);
    if (!h.wait_idle(2000)) return;
    h.report().check(h.done_count() == done_before, "done for the poisoned step after the abort");
    h.poison_after(-1);
    Step clean = h.random_step(64 * (1 + static_cast<int>(h.rng().below(16))),
                               1 + static_cast<int>(h.rng().below(12)), h.rng().chance(50));
    if (!run_checked(h, clean, random_kinds(h.rng(), clean.rows), 0)) return;
  }
}

// elements per cycle with an always-ready port
void scenario_throughput(Harness& h) {
  h.ready_percent = 100;
  h.long_stall_percent = 0;
  h.ack_min = 3;
  h.ack_max = 3;
  struct Case {
    int hidden;
    int rows;
    bool target;
  };
  const Case cases[] = {{64, 512, false}, {256, 512, true}, {1024, 256, true}};
  for (const Case& c : cases) {
    if (!h.bench().running()) return;
    Step step = h.random_step(c.hidden, c.rows, false);
    if (!run_checked(h, step, random_kinds(h.rng(), 16), 0)) return;
    const Active* done = h.last_done();
    if (!done) return;
    int chunks_per_row = c.hidden / kChunk;
    int first = c.rows / 4;
    int last = 3 * c.rows / 4;
    uint64_t start = done->write_cycles[first * chunks_per_row];
    uint64_t end = done->write_cycles[last * chunks_per_row];
    double steady = static_cast<double>(last - first) * c.hidden / static_cast<double>(end - start);
    uint64_t total_cycles = h.bench().cycle() - done->accept_cycle;
    double whole = static_cast<double>(c.rows) * c.hidden / static_cast<double>(total_cycles);
    std::printf("throughput H=%d: %.3f elements per cycle over rows %d to %d, %.3f over the whole step of %d rows\n",
                c.hidden, steady, first, last, whole, c.rows);
    if (c.target) {
      h.report().check(steady >= 32.0, "H=%d sustains %.3f elements per cycle, below 32", c.hidden, steady);
    }
  }
}

// Rows and gammas that make products fall exactly half way after the
// shift, for every power-of-two H. Only negative ties tell rounding away
// from zero from rounding up, so they are counted by element position.
void scenario_ties(Harness& h) {
  constexpr unsigned kPositions = 32;
  unsigned ties = 0;
  std::vector<unsigned> by_position(kPositions, 0);
  for (unsigned hidden = 64; hidden <= 1024 && h.bench().running(); hidden *= 2) {
    for (unsigned spread = 0; spread <= 2; ++spread) {
      for (unsigned shift : {32u + spread, 33u + spread + h.rng().below(7 - spread)}) {
        smn::TieStep tie{hidden, spread, shift};
        if (!smn::tie_step_possible(tie)) continue;
        h.ready_percent = h.rng().chance(50) ? 100 : 60 + static_cast<int>(h.rng().below(40));
        h.ack_max = 1 + static_cast<int>(h.rng().below(6));
        int rows = 4 + static_cast<int>(h.rng().below(hidden <= 256 ? 12 : 5));
        Step step = h.random_step(static_cast<int>(hidden), rows, h.rng().chance(40));
        step.shift = static_cast<int>(shift);
        std::vector<int8_t> gamma = smn::tie_gamma(h.rng(), tie);
        std::vector<int8_t> beta = smn::tie_beta(h.rng(), hidden);
        unsigned step_ties = 0;
        for (int row = 0; row < rows; ++row) {
          std::vector<int8_t> x = smn::tie_row(h.rng(), tie);
          h.write_row(step, row, x);
          for (unsigned k : smn::negative_ties(x, gamma, beta, shift)) {
            ++step_ties;
            ++by_position[k % kPositions];
          }
        }
        h.write_params(step, gamma, beta);
        std::printf("H %u, e %u, shift %u, %d rows: %u negative ties\n", hidden, spread, shift, rows, step_ties);
        ties += step_ties;
        h.submit(step);
        if (!h.run_step(h.step_limit(step))) return;
        h.check_image();
      }
    }
  }
  unsigned missed = static_cast<unsigned>(std::count(by_position.begin(), by_position.end(), 0u));
  std::printf("%u negative ties, %u of %u element positions modulo %u without one\n", ties, missed, kPositions,
              kPositions);
  h.report().check(ties > 0, "no negative tie was reached");
  h.report().check(missed == 0, "%u element positions modulo %u reached no negative tie", missed, kPositions);
}

// A port with a request buffer: ready that ignores valid, long stalls and
// responses later than the minimum, with aborts and poison on the way. The
// rate is then measured with every response a fixed number of cycles late.
void scenario_buffered(Harness& h) {
  uint64_t aborted = 0;
  for (int i = 0; i < 48 && h.bench().running(); ++i) {
    h.ready_percent = 30 + static_cast<int>(h.rng().below(71));
    h.long_stall_percent = h.rng().chance(50) ? 3 : 0;
    h.ack_min = 1;
    h.ack_max = 1 + static_cast<int>(h.rng().below(16));
    h.extra_delay = i % 4 == 0 ? 40 : static_cast<int>(h.rng().below(12));
    int hidden = 64 * (1 + static_cast<int>(h.rng().below(16)));
    int rows = 1 + static_cast<int>(h.rng().below(hidden <= 256 ? 40 : 12));
    Step step = h.random_step(hidden, rows, h.rng().chance(50));
    int kind = i % 3;
    if (kind == 0) {
      if (!run_checked(h, step, random_kinds(h.rng(), rows), h.rng().chance(10) ? 1 : 0)) return;
      continue;
    }
    for (int row = 0; row < rows; ++row) h.fill_row(step, row, kUniform);
    h.fill_params(step, 0);
    uint64_t done_before = h.done_count();
    uint64_t until = h.step_limit(step);
    if (kind == 1) {
      uint64_t chunks_total = static_cast<uint64_t>(rows) * (hidden / kChunk);
      until = h.rng().below(static_cast<uint32_t>(chunks_total * 3 + hidden / 4 + 60));
    } else {
      int reads = hidden / 4 + rows * (hidden / kChunk);
      h.poison_after(static_cast<int>(h.rng().below(static_cast<uint32_t>(reads))));
    }
    h.submit(step);
    for (uint64_t c = 0; c < until && h.bench().running() && h.done_count() == done_before; ++c) h.cycle();
    if (kind == 2) {
      h.report().check(h.poison_sent(), "the poisoned response was not sent");
      h.report().check(h.done_count() == done_before, "done after a poisoned response");
      h.report().check(!h.dut_idle() && !h.dut_ready(), "the poisoned step was dropped before the abort");
    } else if (h.done_count() != done_before) {
      continue;
    }
    ++aborted;
    h.abort_for(1 + static_cast<int>(h.rng().below(4)));
    if (!h.wait_idle(5000)) return;
    h.report().check(h.done_count() == done_before, "done for an aborted step");
    h.poison_after(-1);
    Step clean = h.random_step(64 * (1 + static_cast<int>(h.rng().below(16))),
                               1 + static_cast<int>(h.rng().below(12)), h.rng().chance(50));
    if (!run_checked(h, clean, random_kinds(h.rng(), clean.rows), 0)) return;
  }
  std::printf("%llu steps aborted, %llu responses delayed, %llu returned after an abort had ended\n",
              static_cast<unsigned long long>(aborted), static_cast<unsigned long long>(h.delayed_responses()),
              static_cast<unsigned long long>(h.late_responses()));
  h.report().check(aborted >= 20 && h.delayed_responses() > 1000 && h.late_responses() > 0,
                   "%llu aborts, %llu delayed responses, %llu responses after an abort",
                   static_cast<unsigned long long>(aborted), static_cast<unsigned long long>(h.delayed_responses()),
                   static_cast<unsigned long long>(h.late_responses()));

  h.ready_percent = 100;
  h.long_stall_percent = 0;
  h.extra_delay = 0;
  h.ack_min = 3;
  h.ack_max = 3;
  for (int extra : {3, 8}) {
    if (!h.bench().running()) return;
    h.extra_fixed = extra;
    const int hidden = 256;
    const int rows = 512;
    Step step = h.random_step(hidden, rows, false);
    if (!run_checked(h, step, random_kinds(h.rng(), 16), 0)) return;
    const Active* done = h.last_done();
    if (!done) return;
    int chunks_per_row = hidden / kChunk;
    uint64_t start = done->write_cycles[rows / 4 * chunks_per_row];
    uint64_t end = done->write_cycles[3 * rows / 4 * chunks_per_row];
    double steady = static_cast<double>(rows / 2) * hidden / static_cast<double>(end - start);
    std::printf("H=%d with responses %d cycles late: %.3f elements per cycle over rows %d to %d\n", hidden, extra,
                steady, rows / 4, 3 * rows / 4);
    h.report().check(steady >= 32.0, "H=%d sustains %.3f elements per cycle with responses %d cycles late", hidden,
                     steady, extra);
  }
  h.extra_fixed = 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  smn::Report report(context.get(), "ln");
  auto dut = std::make_unique<Dut>(context.get());
  Harness h(context.get(), dut.get(), &report);
  std::string scenario = smn::plusarg_str(context.get(), "scenario", "random");

  h.reset(4);

  if (scenario == "hidden") {
    scenario_hidden(h);
  } else if (scenario == "extremes") {
    scenario_extremes(h);
  } else if (scenario == "random") {
    scenario_random(h, 60, false);
  } else if (scenario == "inplace") {
    scenario_random(h, 30, true);
  } else if (scenario == "backtoback") {
    scenario_backtoback(h);
  } else if (scenario == "stalls") {
    scenario_stalls(h);
  } else if (scenario == "abort") {
    scenario_abort(h);
  } else if (scenario == "reset") {
    scenario_reset(h);
  } else if (scenario == "poison") {
    scenario_poison(h);
  } else if (scenario == "ties") {
    scenario_ties(h);
  } else if (scenario == "buffered") {
    scenario_buffered(h);
  } else if (scenario == "throughput") {
    scenario_throughput(h);
  } else {
    report.fail("unknown scenario %s", scenario.c_str());
  }

  if (report.ok() && h.bench().running()) h.wait_idle(4000);
  std::printf("%llu steps done in %llu cycles\n", static_cast<unsigned long long>(h.done_count()),
              static_cast<unsigned long long>(h.bench().cycle()));
  return report.finish();
}
