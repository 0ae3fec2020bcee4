#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vsmn_cmdproc.h"
#include "cmdproc_ref.h"
#include "smn_tb.h"

using ref::Instr;
using ref::Kind;
using ref::Plan;
using ref::Step;

namespace {

constexpr uint32_t kUnitCmdproc = 2;
constexpr uint64_t kDefaultCycles = 20000000;

// timing of the stand-ins
struct Timing {
  unsigned pf_latency_min = 4, pf_latency_max = 40;
  unsigned xfer_latency_min = 5, xfer_latency_max = 80;
  unsigned wt_latency_min = 10, wt_latency_max = 80;
  unsigned ready_percent = 60;
  unsigned rsp_gap_percent = 20;
  bool fixed = false;
};

struct FetchReq {
  uint64_t addr;
  unsigned beats;
  uint64_t due;
};

struct Timed {
  uint64_t due;
  int tag;
};

struct ArraySlot {
  bool valid = false;
  bool loaded = false;
  uint64_t load_due = 0;
  ref::TileCmd cmd{};
  unsigned rows_left = 0;
};

enum BankState { kBankFree, kBankFilling, kBankFull };

struct HalfContent {
  bool valid = false;
  int step = -1;
  uint32_t first = 0, blocks = 0, ok = 0;
  unsigned unaccepted = 0;
  unsigned unloaded = 0;
};

class Harness {
 public:
  Harness(VerilatedContext* context, Vsmn_cmdproc* dut, smn::Report* report)
      : context_(context),
        dut_(dut),
        report_(report),
        bench_(context, dut, report, kDefaultCycles),
        rng_(report->seed()) {
    clear_inputs();
  }

  smn::Random& rng() { return rng_; }
  smn::Bench<Vsmn_cmdproc>& bench() { return bench_; }
  Timing timing;
  uint64_t array_busy = 0, gemm_cycles = 0;
  bool trace = false;
  unsigned restarts = 0, restarts_past_zero = 0, fetch_errors = 0;
  unsigned end_aborts = 0;
  // commands taken, tiles by mode
  uint64_t tiles_taken[3] = {0, 0, 0};
  uint64_t softmax_taken = 0, layernorm_taken = 0;
  // cycles from the last load or pass completion to each store command
  std::vector<uint64_t> store_waits;
  // completion latency of chosen steps, by instruction index
  std::map<int, unsigned> slow;
  // weight commands taken over every attempt
  uint64_t weights_taken = 0;
  // cycles of each step of the last attempt, -1 where it did not happen
  struct StepTimes {
    int64_t start = -1, read = -1, done = -1, weights = -1;
  };
  const std::vector<StepTimes>& times() const { return times_; }

  void reset(unsigned cycles) {
    dut_->rst_n = 0;
    ev_held_ = false;
    drop_all(true);
    for (unsigned i = 0; i < cycles; ++i) cycle();
    dut_->rst_n = 1;
  }

  // outcome of one job attempt
  enum class Outcome { kEnd, kEvent, kAborted, kTimeout };

  struct JobSetup {
    std::vector<Instr> program;
    uint64_t prog_addr = 0;
    uint32_t seq_len = 64;
    uint32_t hidden = 256;
    uint32_t heads = 4;
    int abort_after = -1;        // cycles into the attempt, -1 for none
    int error_beat = -1;         // program beat answered with an error
    int reset_after = -1;        // cycles into the attempt
    bool abort_at_end = false;   // a fault meets job_end, so the error manager drains and retries
    unsigned abort_on_weights = 0;  // abort the first attempt once this many weight commands were taken
  };

  // runs a job to its end, an event followed by an abort, or a reset
  Outcome run_job(const JobSetup& setup, bool restart_after_abort) {
    // slow transfers let a step that waits on one show its wait at the ports
    if (!timing.fixed) timing.xfer_latency_max = rng_.chance(40) ? 400 : 80;
    program_ = setup.program;
    prog_addr_ = setup.prog_addr;
    seq_len_ = setup.seq_len;
    shape_ = {setup.seq_len, setup.hidden, setup.heads};
    error_beat_ = setup.error_beat;
    error_used_ = false;

    dut_->job_start = 1;
    dut_->job_prog_addr = prog_addr_;
    dut_->job_prog_len = static_cast<uint32_t>(program_.size());
    dut_->job_seq_len = seq_len_;
    dut_->job_tag = static_cast<uint32_t>(rng_.next());
    dut_->job_hidden = setup.hidden;
    dut_->job_heads = setup.heads;
    dut_->job_ffn = 1024;
    begin_attempt(0);
    if (trace) {
      for (size_t i = 0; i < program_.size(); ++i)
        std::printf("instr %zu: op 0x%02x code 0x%02x\n", i, program_[i].w[0] & 0xff, plan_.steps[i].code);
    }
    cycle();
    dut_->job_start = 0;

    uint64_t attempt_start = bench_.cycle();
    int abort_after = setup.abort_after;
    unsigned abort_on_weights = setup.abort_on_weights;
    bool end_abort = setup.abort_at_end;
    for (;;) {
      if (!bench_.running()) return Outcome::kTimeout;
      // the abort rises in the cycle after job_end, as the error manager raises it
      if (ended_ && end_abort) {
        end_abort = false;
        ended_ = false;
        ++end_aborts;
        restart_at_release_ = true;
        do_abort();
        restart();
        attempt_start = bench_.cycle();
        continue;
      }
      if (ended_) {
        check_complete();
        // the unit must stay quiet and idle after its END
        for (int i = 0; i < 8 && bench_.running(); ++i) cycle();
        report_->check(dut_->idle, "job ended but the unit is not idle");
        return Outcome::kEnd;
      }
      if (setup.reset_after >= 0 && bench_.cycle() - attempt_start >= static_cast<uint64_t>(setup.reset_after)) {
        reset(2 + rng_.below(4));
        return Outcome::kAborted;
      }
      bool fault = event_seen_ || (error_used_ && bench_.cycle() >= error_cycle_ + 12);
      bool timed_abort = abort_after >= 0 && bench_.cycle() - attempt_start >= static_cast<uint64_t>(abort_after);
      if (abort_on_weights && seen_weights_ >= abort_on_weights) {
        timed_abort = true;
        abort_on_weights = 0;
      }
      if (fault || timed_abort) {
        if (event_seen_) check_event();
        // the error manager pulses job_restart in the cycle the abort falls
        restart_at_release_ = restart_after_abort && !(event_seen_ && plan_.code != ref::kEvNone);
        do_abort();
        if (!restart_after_abort || (event_seen_ && plan_.code != ref::kEvNone)) {
          return event_seen_ ? Outcome::kEvent : Outcome::kAborted;
        }
        restart();
        attempt_start = bench_.cycle();
        abort_after = -1;
        abort_on_weights = 0;
        continue;
      }
      cycle();
    }
  }

  void idle_cycles(unsigned count) {
    for (unsigned i = 0; i < count && bench_.running(); ++i) cycle();
  }

  // a dropped job must leave the unit idle, with no fetch of its program
  bool stays_quiet(unsigned count) {
    bool quiet = true;
    for (unsigned i = 0; i < count && bench_.running(); ++i) {
      cycle();
      quiet = quiet && dut_->idle && !dut_->pf_req_valid && !dut_->ld_valid && !dut_->tc_valid;
    }
    return quiet;
  }

  const Plan& plan() const { return plan_; }
  bool event_seen() const { return event_seen_; }
  uint8_t event_code() const { return event_code_; }

 private:
  VerilatedContext* context_;
  Vsmn_cmdproc* dut_;
  smn::Report* report_;
  smn::Bench<Vsmn_cmdproc> bench_;
  smn::Random rng_;

  // job
  std::vector<Instr> program_;
  uint64_t prog_addr_ = 0;
  uint32_t seq_len_ = 64;
  ref::Shape shape_;
  int error_beat_ = -1;
  bool error_used_ = false;
  uint64_t error_cycle_ = 0;
  int error_instr_ = -1;
  Plan plan_;
  bool ended_ = false;
  bool event_seen_ = false;
  uint8_t event_code_ = 0;
  uint64_t event_addr_ = 0;
  bool aborting_ = false;
  bool restart_pending_ = false;

  // progress of the attempt
  size_t seen_loads_ = 0, seen_stores_ = 0, seen_weights_ = 0, seen_tiles_ = 0, seen_contexts_ = 0;
  size_t seen_softmax_ = 0, seen_layernorm_ = 0;
  size_t done_contexts_ = 0;
  std::vector<bool> started_, complete_, read_done_, first_loaded_;
  std::vector<StepTimes> times_;
  std::deque<int> load_steps_, store_steps_;

  // stand-ins
  std::deque<FetchReq> fetch_;
  unsigned fetch_beat_ = 0;
  uint64_t fetch_outstanding_ = 0;
  std::deque<Timed> load_done_, store_read_, store_done_, block_ok_, pass_done_, softmax_done_, layernorm_done_;
  std::deque<int> block_half_;
  // the step whose first sub-stage a block completes, -1 for other blocks
  std::deque<int> block_first_;
  uint64_t wt_free_at_ = 0;
  uint64_t last_completion_ = 0;
  bool st_valid_seen_ = false;
  ArraySlot shadow_, active_;
  BankState bank_[2] = {kBankFree, kBankFree};
  std::deque<ref::Context> held_contexts_;
  bool draining_ = false;
  uint64_t drain_due_ = 0;
  unsigned drain_bank_ = 0;
  std::deque<unsigned> filled_banks_;
  HalfContent half_[2];

  // held command checks
  bool tc_pending_ = false;
  ref::TileCmd tc_pending_cmd_{};

  // the simulator renames the abort port, which clashes with the C library
  void set_abort(uint8_t value) { dut_->__SYM__abort = value; }

  void clear_inputs() {
    dut_->job_start = 0;
    dut_->job_restart = 0;
    set_abort(0);
    dut_->pf_req_ready = 0;
    dut_->pf_rsp_valid = 0;
    dut_->pf_rsp_last = 0;
    dut_->pf_rsp_err = 0;
    dut_->ld_ready = 0;
    dut_->ld_done = 0;
    dut_->st_ready = 0;
    dut_->st_read_done = 0;
    dut_->st_done = 0;
    dut_->wt_ready = 0;
    dut_->wt_block_ok = 0;
    dut_->wt_done = 0;
    dut_->tc_ready = 0;
    dut_->tc_loaded = 0;
    dut_->rc_ready = 0;
    dut_->rq_pass_done = 0;
    dut_->sx_ready = 0;
    dut_->sx_done = 0;
    dut_->ln_ready = 0;
    dut_->ln_done = 0;
    dut_->ev_ready = 0;
  }

  unsigned between(unsigned lo, unsigned hi) { return timing.fixed ? hi : lo + rng_.below(hi - lo + 1); }
  bool ready_draw() { return timing.fixed || rng_.chance(timing.ready_percent); }

  void drop_all(bool with_fetch) {
    if (with_fetch) {
      fetch_.clear();
      fetch_beat_ = 0;
      fetch_outstanding_ = 0;
    }
    load_done_.clear();
    store_read_.clear();
    store_done_.clear();
    block_ok_.clear();
    block_half_.clear();
    block_first_.clear();
    pass_done_.clear();
    softmax_done_.clear();
    layernorm_done_.clear();
    load_steps_.clear();
    store_steps_.clear();
    shadow_ = ArraySlot();
    active_ = ArraySlot();
    bank_[0] = bank_[1] = kBankFree;
    held_contexts_.clear();
    filled_banks_.clear();
    draining_ = false;
    half_[0] = half_[1] = HalfContent();
    tc_pending_ = false;
  }

  void begin_attempt(int first) {
    plan_ = ref::plan_attempt(program_, prog_addr_, shape_, first);
    ended_ = false;
    event_seen_ = false;
    seen_loads_ = seen_stores_ = seen_weights_ = seen_tiles_ = seen_contexts_ = 0;
    seen_softmax_ = seen_layernorm_ = 0;
    done_contexts_ = 0;
    started_.assign(program_.size() + 1, false);
    complete_.assign(program_.size() + 1, false);
    read_done_.assign(program_.size() + 1, false);
    first_loaded_.assign(program_.size() + 1, false);
    times_.assign(program_.size() + 1, StepTimes());
  }

  unsigned latency_of(int step) {
    auto it = slow.find(step);
    return it != slow.end() ? it->second : between(timing.xfer_latency_min, timing.xfer_latency_max);
  }

  bool is_work(const Step& s) const {
    return s.kind == Kind::kLoad || s.kind == Kind::kStore || s.kind == Kind::kParam ||
           s.kind == Kind::kGemm || s.kind == Kind::kQk || s.kind == Kind::kAv || s.kind == Kind::kSoftmax ||
           s.kind == Kind::kLayernorm;
  }

  // a step may start only once older conflicting steps and older barriers are done
  void check_start(int index, const char* what) {
    if (index < 0) return;
    if (started_[index]) return;
    started_[index] = true;
    times_[index].start = static_cast<int64_t>(bench_.cycle());
    const Step& s = plan_.steps[index];
    if (error_instr_ >= 0 && index >= error_instr_) {
      report_->fail("%s of instruction %d started after its fetch failed", what, index);
    }
    if (plan_.stop >= 0 && index >= plan_.stop) {
      report_->fail("%s of instruction %d started at or past the stop at %d", what, index, plan_.stop);
    }
    int barrier = -1;
    for (int i = index - 1; i >= plan_.first; --i) {
      if (plan_.steps[i].kind == Kind::kBoundary) {
        barrier = i;
        break;
      }
    }
    // steps of one port start in program order, and a step starts only
    // from the window, which holds at most eight entered steps not completed
    int waiting_older = 0;
    for (int i = plan_.first; i < index; ++i) {
      const Step& older = plan_.steps[i];
      bool done = is_work(older) ? complete_[i] : fence_passed(i);
      if (!done) ++waiting_older;
      if (is_work(older) && ref::port_of(older.kind) == ref::port_of(s.kind) && !started_[i])
        report_->fail("%s of instruction %d started ahead of instruction %d of its own port", what, index, i);
      // load bursts go ahead of weight bursts, so a LOAD waits for the first
      // sub-stage of every older GEMM
      if (ref::port_of(s.kind) == ref::Port::kLoad && older.kind == Kind::kGemm && !first_loaded_[i])
        report_->fail("%s of instruction %d started before the first weights of GEMM %d loaded", what, index, i);
    }
    if (waiting_older >= ref::kWindow)
      report_->fail("%s of instruction %d started behind %d steps not completed, more than the window holds",
                    what, index, waiting_older);
    for (int i = plan_.first; i < index; ++i) {
      const Step& older = plan_.steps[i];
      if (!is_work(older) || complete_[i]) continue;
      if (i < barrier) {
        report_->fail("%s of instruction %d started before instruction %d ahead of its BOUNDARY completed",
                      what, index, i);
      } else if (ref::steps_conflict(older, s, read_done_[i])) {
        report_->fail("%s of instruction %d started while conflicting instruction %d is in flight", what,
                      index, i);
      }
    }
  }

  // a BOUNDARY has passed at the earliest once every step ahead of it has completed
  bool fence_passed(int index) const {
    for (int i = plan_.first; i < index; ++i)
      if (is_work(plan_.steps[i]) && !complete_[i]) return false;
    return true;
  }

  void complete_step(int index) {
    if (index >= 0 && !complete_[index]) times_[index].done = static_cast<int64_t>(bench_.cycle());
    if (index >= 0) complete_[index] = true;
  }

  // drives the stand-in outputs of this cycle
  void drive() {
    uint64_t now = bench_.cycle();
    dut_->pf_req_ready = !aborting_ && ready_draw();
    dut_->pf_rsp_valid = 0;
    dut_->pf_rsp_last = 0;
    dut_->pf_rsp_err = 0;
    if (!fetch_.empty() && fetch_.front().due <= now && (timing.fixed || !rng_.chance(timing.rsp_gap_percent))) {
      const FetchReq& req = fetch_.front();
      uint64_t addr = req.addr + 32ull * fetch_beat_;
      dut_->pf_rsp_valid = 1;
      dut_->pf_rsp_last = fetch_beat_ + 1 == req.beats;
      uint64_t offset = addr - prog_addr_;
      bool mapped = addr >= prog_addr_ && offset < 64ull * program_.size();
      int beat = mapped ? static_cast<int>(offset / 32) : -1;
      bool inject = beat >= 0 && beat == error_beat_ && !error_used_;
      dut_->pf_rsp_err = !mapped || inject || (aborting_ && rng_.chance(10));
      if (inject) {
        error_used_ = true;
        error_cycle_ = now;
        error_instr_ = beat / 2;
        ++fetch_errors;
      }
      for (int word = 0; word < 8; ++word) {
        uint32_t value = 0;
        if (mapped) value = program_[beat / 2].w[(beat % 2) * 8 + word];
        dut_->pf_rsp_data[word] = value;
      }
    }

    dut_->ld_ready = !aborting_ && ready_draw();
    dut_->st_ready = !aborting_ && ready_draw();
    dut_->wt_ready = !aborting_ && ready_draw();
    dut_->ld_done = !load_done_.empty() && load_done_.front().due <= now;
    dut_->st_read_done = !store_read_.empty() && store_read_.front().due <= now;
    dut_->st_done = !store_done_.empty() && store_done_.front().due <= now;
    dut_->wt_block_ok = !block_ok_.empty() && block_ok_.front().due <= now;
    dut_->wt_done = dut_->wt_block_ok && block_ok_.front().tag;
    dut_->tc_ready = !shadow_.valid;
    dut_->tc_loaded = shadow_.valid && !shadow_.loaded && shadow_.load_due <= now;
    unsigned held = static_cast<unsigned>(held_contexts_.size()) + (draining_ ? 1 : 0);
    dut_->rc_ready = held < 2 && ready_draw();
    dut_->rq_pass_done = !pass_done_.empty() && pass_done_.front().due <= now;
    // each row-step unit takes one step at a time
    dut_->sx_ready = !aborting_ && softmax_done_.empty() && ready_draw();
    dut_->ln_ready = !aborting_ && layernorm_done_.empty() && ready_draw();
    dut_->sx_done = !softmax_done_.empty() && softmax_done_.front().due <= now;
    dut_->ln_done = !layernorm_done_.empty() && layernorm_done_.front().due <= now;
    // the error manager may take an event some cycles late
    dut_->ev_ready = timing.fixed || rng_.chance(40);
  }

  void observe() {
    uint64_t now = bench_.cycle();

    // expected gemm_active, before this cycle's completions
    if (!aborting_ && dut_->tc_valid && seen_tiles_ < plan_.tiles.size()) {
      check_start(plan_.tiles[seen_tiles_].step, "tile command");
    }
    bool gemm_expected = false;
    for (size_t i = 0; i < plan_.steps.size(); ++i) {
      if (plan_.steps[i].kind == Kind::kGemm && started_[i] && !complete_[i] &&
          static_cast<int>(i) >= plan_.first)
        gemm_expected = true;
    }
    if (!aborting_) {
      report_->check(dut_->gemm_active == gemm_expected, "gemm_active is %d, expected %d at cycle %" PRIu64,
                     dut_->gemm_active, gemm_expected, now);
    }
    if (trace) {
      std::printf("%" PRIu64 ": tc %d/%d ld %d/%d st %d/%d wt %d/%d rc %d/%d pass %d loaded %d ok %d act %d/%d ab %d idle %d\n",
                  now, dut_->tc_valid, dut_->tc_ready, dut_->ld_valid, dut_->ld_ready, dut_->st_valid,
                  dut_->st_ready, dut_->wt_valid, dut_->wt_ready, dut_->rc_valid, dut_->rc_ready,
                  dut_->rq_pass_done, dut_->tc_loaded, dut_->wt_block_ok, dut_->gemm_active, gemm_expected,
                  aborting_, dut_->idle);
    }
    if (dut_->gemm_active) ++gemm_cycles;
    if (active_.valid) ++array_busy;
    if (dut_->st_valid && !st_valid_seen_) store_waits.push_back(now - last_completion_);
    st_valid_seen_ = dut_->st_valid;
    if (dut_->ld_done || dut_->rq_pass_done) last_completion_ = now;

    // program fetch
    if (dut_->pf_req_valid && dut_->pf_req_ready) {
      uint64_t addr = dut_->pf_req_addr;
      unsigned beats = dut_->pf_req_beats;
      uint64_t end = prog_addr_ + 64ull * program_.size();
      report_->check(addr >= prog_addr_ && addr + 32ull * beats <= end,
                     "program fetch 0x%" PRIx64 " of %u beats outside the program", addr, beats);
      report_->check(beats >= 1 && beats <= 8 && (addr % 32) == 0 && (addr >> 12) == ((addr + 32ull * beats - 1) >> 12),
                     "program fetch burst shape 0x%" PRIx64 " %u", addr, beats);
      if (restart_pending_) {
        restart_pending_ = false;
        check_restart_point(addr);
      }
      fetch_.push_back({addr, beats, now + between(timing.pf_latency_min, timing.pf_latency_max)});
      fetch_outstanding_ += beats;
    }
    if (dut_->pf_rsp_valid) {
      ++fetch_beat_;
      --fetch_outstanding_;
      if (fetch_beat_ == fetch_.front().beats) {
        fetch_.pop_front();
        fetch_beat_ = 0;
      }
    }

    // loads and stores
    if (dut_->ld_valid && dut_->ld_ready) {
      ref::XferCmd got{-1, {dut_->ld_mem_addr, dut_->ld_spad_addr, dut_->ld_row_bytes, dut_->ld_rows,
                            dut_->ld_mem_stride, dut_->ld_spad_stride}};
      if (report_->check(seen_loads_ < plan_.loads.size(), "unexpected load command")) {
        const ref::XferCmd& want = plan_.loads[seen_loads_++];
        report_->check(got == want, "load %zu: got mem 0x%" PRIx64 " spad 0x%x, expected mem 0x%" PRIx64 " spad 0x%x",
                       seen_loads_ - 1, got.xfer.mem, got.xfer.spad, want.xfer.mem, want.xfer.spad);
        check_start(want.step, "load");
        load_steps_.push_back(want.step);
        uint64_t due = std::max(now + latency_of(want.step), load_done_.empty() ? 0 : load_done_.back().due + 1);
        load_done_.push_back({due, want.step});
      }
    }
    if (dut_->ld_done) {
      complete_step(load_done_.front().tag);
      load_done_.pop_front();
    }
    if (dut_->st_valid && dut_->st_ready) {
      ref::XferCmd got{-1, {dut_->st_mem_addr, dut_->st_spad_addr, dut_->st_row_bytes, dut_->st_rows,
                            dut_->st_mem_stride, dut_->st_spad_stride}};
      if (report_->check(seen_stores_ < plan_.stores.size(), "unexpected store command")) {
        const ref::XferCmd& want = plan_.stores[seen_stores_++];
        report_->check(got == want, "store %zu: got mem 0x%" PRIx64 " spad 0x%x, expected mem 0x%" PRIx64 " spad 0x%x",
                       seen_stores_ - 1, got.xfer.mem, got.xfer.spad, want.xfer.mem, want.xfer.spad);
        check_start(want.step, "store");
        // the last beat leaves the scratchpad well before the last write response
        uint64_t read = std::max(now + between(2, timing.xfer_latency_min + 8),
                                 store_read_.empty() ? 0 : store_read_.back().due + 1);
        uint64_t due = std::max(read + latency_of(want.step), store_done_.empty() ? 0 : store_done_.back().due + 1);
        store_read_.push_back({read, want.step});
        store_done_.push_back({due, want.step});
      }
    }
    if (dut_->st_read_done) {
      if (report_->check(!store_read_.empty(), "st_read_done with no store")) {
        read_done_[store_read_.front().tag] = true;
        times_[store_read_.front().tag].read = static_cast<int64_t>(now);
        store_read_.pop_front();
      }
    }
    if (dut_->st_done) {
      complete_step(store_done_.front().tag);
      store_done_.pop_front();
    }

    // weight sub-stages
    if (dut_->wt_valid && dut_->wt_ready) {
      ref::WeightCmd got{-1, dut_->wt_mem_addr, dut_->wt_spad_addr, dut_->wt_payload_bytes, dut_->wt_blocks,
                         dut_->wt_tag, dut_->wt_first_block};
      if (report_->check(seen_weights_ < plan_.weights.size(), "unexpected weight command")) {
        const ref::WeightCmd& want = plan_.weights[seen_weights_++];
        ++weights_taken;
        if (times_[want.step].weights < 0) times_[want.step].weights = static_cast<int64_t>(now);
        report_->check(got == want,
                       "weight %zu: got mem 0x%" PRIx64 " spad 0x%x blocks %u first %u, expected mem 0x%" PRIx64
                       " spad 0x%x blocks %u first %u",
                       seen_weights_ - 1, got.mem, got.spad, got.blocks, got.first, want.mem, want.spad,
                       want.blocks, want.first);
        int h = want.spad ? 1 : 0;
        HalfContent& half = half_[h];
        report_->check(half.unaccepted == 0 && half.unloaded == 0,
                       "weight half %d refilled while %u tile commands still need it", h,
                       half.unaccepted + half.unloaded);
        half = HalfContent();
        half.valid = true;
        half.step = want.step;
        half.first = want.first;
        half.blocks = want.blocks;
        for (const ref::TileCmd& t : plan_.tiles) {
          if (t.step == want.step && t.half == h && t.block >= want.first && t.block < want.first + want.blocks)
            ++half.unaccepted;
        }
        uint64_t start = std::max(now + between(timing.wt_latency_min, timing.wt_latency_max), wt_free_at_);
        for (uint32_t b = 0; b < want.blocks; ++b) {
          start += (want.payload + 32) / 32;
          block_ok_.push_back({start, b + 1 == want.blocks});
          block_half_.push_back(h);
          block_first_.push_back(want.first == 0 && b + 1 == want.blocks ? want.step : -1);
        }
        wt_free_at_ = start;
      }
    }
    if (dut_->wt_block_ok) {
      int h = block_half_.front();
      ++half_[h].ok;
      if (block_first_.front() >= 0) first_loaded_[block_first_.front()] = true;
      block_ok_.pop_front();
      block_half_.pop_front();
      block_first_.pop_front();
    }

    // tile commands and the array
    if (dut_->tc_valid && !aborting_) {
      ref::TileCmd got{};
      got.mode = dut_->tc_mode;
      got.w_pitch = dut_->tc_w_pitch;
      got.k_valid = dut_->tc_k_valid;
      got.n_valid = dut_->tc_n_valid;
      got.bank = dut_->tc_bank;
      got.first = dut_->tc_first;
      got.last = dut_->tc_last;
      got.w_addr = dut_->tc_w_addr;
      got.bias_en = dut_->tc_bias_en;
      got.bias_addr = dut_->tc_bias_addr;
      got.x_addr = dut_->tc_x_addr;
      got.x_pitch = dut_->tc_x_pitch;
      got.rows = dut_->tc_rows;
      got.rows_valid = dut_->tc_rows_valid;
      if (tc_pending_) report_->check(got == tc_pending_cmd_, "tile command changed while waiting");
      tc_pending_ = !dut_->tc_ready;
      tc_pending_cmd_ = got;
      if (dut_->tc_ready) {
        if (report_->check(seen_tiles_ < plan_.tiles.size(), "unexpected tile command")) {
          const ref::TileCmd& want = plan_.tiles[seen_tiles_++];
          if (want.mode < 3) ++tiles_taken[want.mode];
          report_->check(got == want,
                         "tile %zu: got mode %u bank %u first %u w 0x%x/%u bias %u 0x%x x 0x%x/%u rows %u/%u "
                         "lanes %u/%u, expected mode %u bank %u first %u w 0x%x/%u bias %u 0x%x x 0x%x/%u rows "
                         "%u/%u lanes %u/%u",
                         seen_tiles_ - 1, got.mode, got.bank, got.first, got.w_addr, got.w_pitch, got.bias_en,
                         got.bias_addr, got.x_addr, got.x_pitch, got.rows, got.rows_valid, got.k_valid,
                         got.n_valid, want.mode, want.bank, want.first, want.w_addr, want.w_pitch, want.bias_en,
                         want.bias_addr, want.x_addr, want.x_pitch, want.rows, want.rows_valid, want.k_valid,
                         want.n_valid);
          if (want.half >= 0) {
            HalfContent& half = half_[want.half];
            bool holds = half.valid && half.step == want.step && want.block >= half.first &&
                         want.block < half.first + half.blocks;
            report_->check(holds && half.ok > want.block - half.first,
                           "tile %zu reads block %u of half %d before it passed its check", seen_tiles_ - 1,
                           want.block, want.half);
            if (half.unaccepted) --half.unaccepted;
            ++half.unloaded;
          }
          shadow_.valid = true;
          shadow_.loaded = false;
          shadow_.load_due = now + between(2, 6);
          shadow_.cmd = want;
        }
      }
    } else {
      tc_pending_ = false;
    }
    if (dut_->tc_loaded) {
      shadow_.loaded = true;
      if (shadow_.cmd.half >= 0) {
        HalfContent& half = half_[shadow_.cmd.half];
        if (half.unloaded) --half.unloaded;
      }
    }

    // requantizer contexts
    if (dut_->rc_valid && dut_->rc_ready) {
      ref::Context got{-1,
                       false,
                       dut_->rc_mode,
                       dut_->rc_bank,
                       dut_->rc_dst_addr,
                       dut_->rc_dst_pitch,
                       dut_->rc_rows_valid,
                       dut_->rc_cols_valid,
                       dut_->rc_factor,
                       dut_->rc_shift,
                       dut_->rc_gelu,
                       dut_->rc_gelu_load,
                       dut_->rc_residual,
                       dut_->rc_res_addr,
                       dut_->rc_res_scale,
                       dut_->rc_res_shift};
      if (report_->check(seen_contexts_ < plan_.contexts.size(), "unexpected requantizer context")) {
        const ref::Context& want = plan_.contexts[seen_contexts_++];
        report_->check(got == want,
                       "context %zu: got mode %u bank %u dst 0x%x/%u rows %u cols %u gelu %u/%u res 0x%x, expected "
                       "mode %u bank %u dst 0x%x/%u rows %u cols %u gelu %u/%u res 0x%x",
                       seen_contexts_ - 1, got.mode, got.bank, got.dst, got.pitch, got.rows_valid, got.cols_valid,
                       got.gelu, got.gelu_load, got.res_addr, want.mode, want.bank, want.dst, want.pitch,
                       want.rows_valid, want.cols_valid, want.gelu, want.gelu_load, want.res_addr);
        held_contexts_.push_back(want);
      }
    }
    if (dut_->rq_pass_done) {
      pass_done_.pop_front();
      if (report_->check(done_contexts_ < plan_.contexts.size(), "pass done with no pass")) {
        const ref::Context& c = plan_.contexts[done_contexts_++];
        if (c.last_pass) complete_step(c.step);
      }
    }

    // row steps
    if (dut_->sx_valid && dut_->sx_ready) {
      ref::RowCmd got{-1, dut_->sx_src_addr, dut_->sx_dst_addr, dut_->sx_src_pitch, dut_->sx_dst_pitch,
                      dut_->sx_rows, dut_->sx_keys, 0, 0, 0};
      if (report_->check(seen_softmax_ < plan_.softmax.size(), "unexpected softmax step")) {
        const ref::RowCmd& want = plan_.softmax[seen_softmax_++];
        ++softmax_taken;
        report_->check(got == want,
                       "softmax %zu: got 0x%x/%u to 0x%x/%u rows %u keys %u, expected 0x%x/%u to 0x%x/%u rows %u "
                       "keys %u",
                       seen_softmax_ - 1, got.src, got.src_pitch, got.dst, got.dst_pitch, got.rows, got.size,
                       want.src, want.src_pitch, want.dst, want.dst_pitch, want.rows, want.size);
        check_start(want.step, "softmax");
        softmax_done_.push_back({now + latency_of(want.step), want.step});
      }
    }
    if (dut_->sx_done) {
      complete_step(softmax_done_.front().tag);
      softmax_done_.pop_front();
    }
    if (dut_->ln_valid && dut_->ln_ready) {
      ref::RowCmd got{-1,           dut_->ln_src_addr, dut_->ln_dst_addr, dut_->ln_src_pitch, dut_->ln_dst_pitch,
                      dut_->ln_rows, dut_->ln_hidden,  dut_->ln_gamma,    dut_->ln_beta,      dut_->ln_shift};
      if (report_->check(seen_layernorm_ < plan_.layernorm.size(), "unexpected layer-norm step")) {
        const ref::RowCmd& want = plan_.layernorm[seen_layernorm_++];
        ++layernorm_taken;
        report_->check(got == want,
                       "layer norm %zu: got 0x%x/%u to 0x%x/%u rows %u hidden %u gamma 0x%x beta 0x%x shift %u, "
                       "expected 0x%x/%u to 0x%x/%u rows %u hidden %u gamma 0x%x beta 0x%x shift %u",
                       seen_layernorm_ - 1, got.src, got.src_pitch, got.dst, got.dst_pitch, got.rows, got.size,
                       got.gamma, got.beta, got.shift, want.src, want.src_pitch, want.dst, want.dst_pitch,
                       want.rows, want.size, want.gamma, want.beta, want.shift);
        check_start(want.step, "layer norm");
        layernorm_done_.push_back({now + latency_of(want.step), want.step});
      }
    }
    if (dut_->ln_done) {
      complete_step(layernorm_done_.front().tag);
      layernorm_done_.pop_front();
    }

    // events are held until taken, and counted at the handshake
    if (ev_held_) {
      report_->check(dut_->ev_valid && dut_->ev_code == held_code_ && dut_->ev_addr == held_addr_,
                     "event changed or dropped before it was taken");
    }
    ev_held_ = dut_->ev_valid && !dut_->ev_ready;
    held_code_ = dut_->ev_code;
    held_addr_ = dut_->ev_addr;

    // events and job end
    if (dut_->ev_valid && dut_->ev_ready) {
      report_->check(!event_seen_, "second event from the command processor");
      event_seen_ = true;
      event_code_ = dut_->ev_code;
      event_addr_ = dut_->ev_addr;
      report_->check_eq(dut_->ev_unit, kUnitCmdproc, "event unit");
    }
    if (dut_->job_end) {
      report_->check(!aborting_ && plan_.code == ref::kEvNone && !event_seen_ && !error_used_,
                     "job_end in a faulted attempt");
      ended_ = true;
    }
    if (dut_->idle) {
      report_->check(fetch_outstanding_ == 0, "idle with %" PRIu64 " program beats outstanding",
                     fetch_outstanding_);
    }
  }

  // array streaming and requantizer drain, for the next cycle
  void advance() {
    uint64_t now = bench_.cycle();
    if (aborting_) return;
    if (active_.valid) {
      if (--active_.rows_left == 0) {
        if (active_.cmd.last) {
          bank_[active_.cmd.bank] = kBankFull;
          filled_banks_.push_back(active_.cmd.bank);
        }
        active_.valid = false;
      }
    }
    if (!active_.valid && shadow_.valid && shadow_.loaded &&
        (!shadow_.cmd.first || bank_[shadow_.cmd.bank] == kBankFree)) {
      if (shadow_.cmd.first) bank_[shadow_.cmd.bank] = kBankFilling;
      active_ = shadow_;
      active_.rows_left = shadow_.cmd.rows;
      shadow_ = ArraySlot();
    }
    if (draining_ && drain_due_ <= now) {
      draining_ = false;
      bank_[drain_bank_] = kBankFree;
      pass_done_.push_back({now + 3, 0});
    }
    if (!draining_ && !held_contexts_.empty() && !filled_banks_.empty()) {
      const ref::Context& c = held_contexts_.front();
      if (bank_[c.bank] == kBankFull) {
        report_->check(filled_banks_.front() == c.bank, "bank %u filled out of context order",
                       filled_banks_.front());
        filled_banks_.pop_front();
        draining_ = true;
        drain_bank_ = c.bank;
        drain_due_ = now + 2 * c.rows_valid + 4;
        held_contexts_.pop_front();
      }
    }
  }

  void cycle() {
    drive();
    dut_->eval();
    if (dut_->rst_n) observe();
    advance();
    bench_.tick();
  }

  void check_event() {
    report_->check(plan_.code != ref::kEvNone, "event 0x%02x from a program without a fault", event_code_);
    if (plan_.code != ref::kEvNone) {
      report_->check_eq(event_code_, plan_.code, "event code");
      report_->check_eq(event_addr_, plan_.code_addr, "event address");
    }
  }

  void check_complete() {
    report_->check(seen_loads_ == plan_.loads.size(), "%zu of %zu loads seen", seen_loads_, plan_.loads.size());
    report_->check(seen_stores_ == plan_.stores.size(), "%zu of %zu stores seen", seen_stores_,
                   plan_.stores.size());
    report_->check(seen_weights_ == plan_.weights.size(), "%zu of %zu weight commands seen", seen_weights_,
                   plan_.weights.size());
    report_->check(seen_tiles_ == plan_.tiles.size(), "%zu of %zu tile commands seen", seen_tiles_,
                   plan_.tiles.size());
    report_->check(done_contexts_ == plan_.contexts.size(), "%zu of %zu passes done", done_contexts_,
                   plan_.contexts.size());
    report_->check(seen_softmax_ == plan_.softmax.size(), "%zu of %zu softmax steps seen", seen_softmax_,
                   plan_.softmax.size());
    report_->check(seen_layernorm_ == plan_.layernorm.size(), "%zu of %zu layer-norm steps seen",
                   seen_layernorm_, plan_.layernorm.size());
    for (int i = plan_.first; i < plan_.stop; ++i) {
      if (is_work(plan_.steps[i])) report_->check(complete_[i], "instruction %d never completed", i);
    }
    report_->check(fetch_outstanding_ == 0, "job ended with program beats outstanding");
  }

  // abort: hold until the unit is idle and every beat has returned
  void do_abort() {
    aborting_ = true;
    set_abort(1);
    restart_candidates();
    drop_all(false);
    unsigned hold = 0;
    while (bench_.running()) {
      cycle();
      ++hold;
      if (hold > 4 && dut_->idle && fetch_.empty()) break;
    }
    report_->check(dut_->pf_req_valid == 0 && dut_->ld_valid == 0 && dut_->st_valid == 0 &&
                       dut_->wt_valid == 0 && dut_->tc_valid == 0 && dut_->rc_valid == 0 &&
                       dut_->sx_valid == 0 && dut_->ln_valid == 0 && dut_->ev_valid == 0,
                   "a request is still pending after the abort drained");
    set_abort(0);
    aborting_ = false;
    drop_all(false);
    // nothing of the aborted attempt is active any more
    started_.assign(started_.size(), false);
    dut_->job_restart = restart_at_release_;
    cycle();
    dut_->job_restart = 0;
  }

  bool restart_at_release_ = false;
  bool ev_held_ = false;
  uint8_t held_code_ = 0;
  uint64_t held_addr_ = 0;

  std::vector<int> allowed_restart_;

  void restart_candidates() {
    allowed_restart_.clear();
    int last_started = -1;
    for (int i = plan_.first; i < static_cast<int>(program_.size()); ++i)
      if (started_[i]) last_started = i;
    int lower = plan_.first;
    for (int i = plan_.first; i < last_started; ++i)
      if (plan_.steps[i].kind == Kind::kBoundary) lower = i + 1;
    allowed_restart_.push_back(lower);
    int limit = plan_.stop >= 0 ? plan_.stop : static_cast<int>(program_.size());
    for (int b = std::max(last_started + 1, plan_.first); b < limit; ++b) {
      if (plan_.steps[b].kind != Kind::kBoundary) continue;
      bool all_done = true;
      for (int i = plan_.first; i < b; ++i)
        if (is_work(plan_.steps[i]) && !complete_[i]) all_done = false;
      if (!all_done) break;
      allowed_restart_.push_back(b + 1);
    }
  }

  void restart() {
    error_instr_ = -1;
    error_beat_ = -1;
    error_used_ = false;
    restart_pending_ = true;
    // the plan is fixed once the first fetch shows the checkpoint
    begin_attempt(allowed_restart_.front());
  }

  void check_restart_point(uint64_t addr) {
    int point = static_cast<int>((addr - prog_addr_) / 64);
    bool ok = std::find(allowed_restart_.begin(), allowed_restart_.end(), point) != allowed_restart_.end();
    ++restarts;
    if (point > 0) ++restarts_past_zero;
    report_->check(ok && (addr - prog_addr_) % 64 == 0, "restart fetched instruction %d, not a valid checkpoint",
                   point);
    if (ok && point != plan_.first) begin_attempt(point);
  }
};

// program generation

struct Builder {
  smn::Random& rng;
  uint32_t seq_len;
  std::vector<Instr> program;
  unsigned gemm_count = 0;
  uint32_t hidden = 256;
  uint32_t heads = 4;
  bool attention = false;
  bool built_only = false;  // no step that this build rejects as not built

  uint32_t head() const { return hidden / heads; }

  uint32_t group_bytes() const { return 64 * ref::kSpadDepth; }

  uint32_t slot(unsigned group, uint32_t offset) const { return (group << 17) + offset; }

  uint64_t mem_buffer(unsigned index) const { return 0x1000000000ull + 0x8000ull * index; }

  uint32_t pitch_for(uint32_t width) {
    uint32_t pitch = width + 32 * rng.below(3);
    while (seq_len * pitch > group_bytes() && pitch > width) pitch -= 32;
    return pitch;
  }

  void add_load() {
    unsigned group = 2 + rng.below(6);
    uint32_t row_bytes = 32 * (1 + rng.below(4));
    uint32_t rows = 1 + rng.below(seq_len);
    uint32_t stride = row_bytes + 32 * rng.below(2);
    while (rows * stride > group_bytes()) --rows;
    uint32_t offset = 32 * rng.below(4);
    if ((rows - 1) * stride + row_bytes + offset > group_bytes()) offset = 0;
    program.push_back(ref::make_load(mem_buffer(rng.below(4)) + 32 * rng.below(8), slot(group, offset), row_bytes,
                                     rows, stride, stride));
  }

  void add_store() {
    unsigned group = 2 + rng.below(6);
    uint32_t row_bytes = 32 * (1 + rng.below(4));
    uint32_t rows = 1 + rng.below(seq_len);
    uint32_t stride = row_bytes;
    while (rows * stride > group_bytes()) --rows;
    program.push_back(
        ref::make_store(mem_buffer(rng.below(4)) + 32 * rng.below(8), slot(group, 0), row_bytes, rows, stride, stride));
  }

  void add_param() {
    uint32_t bytes = 32 * (1 + rng.below(8));
    uint32_t offset = rng.chance(30) ? 0 : 32 * rng.below(64);
    program.push_back(ref::make_param(mem_buffer(4) + 32 * rng.below(16), offset, bytes));
    // a second copy into the same bytes must wait for the first
    if (rng.chance(30)) {
      program.push_back(ref::make_param(mem_buffer(5) + 32 * rng.below(16), offset + 32 * rng.below(2), bytes));
    }
  }

  void add_gemm(uint32_t max_k, uint32_t max_n) {
    ref::GemmArgs g;
    uint32_t k_step = std::max<uint32_t>(32, ref::kPeMults);
    uint32_t n_step = std::max<uint32_t>(32, ref::kNumPe);
    g.k = k_step * (1 + rng.below(max_k / k_step));
    g.n = n_step * (1 + rng.below(max_n / n_step));
    unsigned groups[6] = {2, 3, 4, 5, 6, 7};
    for (int i = 5; i > 0; --i) std::swap(groups[i], groups[rng.below(i + 1)]);
    g.x_pitch = pitch_for(g.k);
    g.y_pitch = pitch_for(g.n);
    g.x = slot(groups[0], 0);
    g.y = slot(groups[1], 0);
    g.r = slot(groups[2], 0);
    g.residual = rng.chance(30);
    g.gelu = !g.residual && rng.chance(30);
    if (!g.residual && rng.chance(50)) g.r = 0;
    g.weights = 0x2000000000ull + 0x1000000ull * gemm_count + 32 * rng.below(4);
    g.tag = rng.below(65536);
    g.factor = static_cast<uint32_t>(rng.next());
    g.shift = rng.below(64);
    g.rshift = rng.below(64);
    g.rscale = rng.below(256);
    g.sub_blocks = 1 + rng.below(3);
    if (rng.chance(30)) {
      uint32_t first = 0;
      g.rows = pick_rows(first);
      g.x += first * g.x_pitch;
      g.y += first * g.y_pitch;
      if (g.r) g.r += first * g.y_pitch;
    }
    ++gemm_count;
    program.push_back(ref::make_gemm(g));
  }

  // rows of a compute step: all L, or a chunk that starts at row first
  uint32_t pick_rows(uint32_t& first) {
    first = 0;
    if (rng.chance(50)) return 0;
    uint32_t rows = 1 + rng.below(seq_len);
    first = rng.below(seq_len - rows + 1);
    return rows;
  }

  void shuffle_groups(unsigned* groups) {
    for (unsigned i = 0; i < 6; ++i) groups[i] = 2 + i;
    for (int i = 5; i > 0; --i) std::swap(groups[i], groups[rng.below(i + 1)]);
  }

  uint32_t score_pitch() { return (seq_len + 31) / 32 * 32 + 32 * rng.below(2); }

  // one head of a layer whose Q, K, V and O are L x hidden in their own groups
  void add_attention(bool qk) {
    unsigned groups[6];
    shuffle_groups(groups);
    uint32_t dh = head(), column = dh * rng.below(heads), first = 0;
    ref::AttnArgs t;
    t.head = dh;
    t.rows = pick_rows(first);
    t.factor = static_cast<uint32_t>(rng.next());
    t.shift = rng.below(64);
    uint32_t scores = score_pitch();
    if (qk) {
      t.pitch_lo = hidden;
      t.pitch_hi = scores;
      t.a = slot(groups[0], column) + first * hidden;
      t.b = slot(rng.chance(20) ? groups[0] : groups[1], dh * rng.below(heads));
      t.c = slot(groups[2], 0) + first * scores;
    } else {
      t.pitch_lo = scores;
      t.pitch_hi = hidden;
      t.a = slot(groups[0], 0) + first * scores;
      t.b = slot(groups[1], column);
      t.c = slot(groups[2], column) + first * hidden;
    }
    program.push_back(ref::make_attention(qk ? ref::kOpQk : ref::kOpAv, t));
  }

  void add_softmax() {
    unsigned groups[6];
    shuffle_groups(groups);
    uint32_t first = 0;
    ref::RowArgs r;
    r.rows = pick_rows(first);
    r.src_pitch = score_pitch();
    r.src = slot(groups[0], 0) + first * r.src_pitch;
    if (rng.chance(40)) {
      r.dst = r.src;
      r.dst_pitch = r.src_pitch;
    } else {
      r.dst_pitch = score_pitch();
      r.dst = slot(groups[1], 0) + first * r.dst_pitch;
    }
    program.push_back(ref::make_softmax(r));
  }

  void add_layernorm() {
    unsigned groups[6];
    shuffle_groups(groups);
    uint32_t first = 0;
    ref::RowArgs r;
    r.rows = pick_rows(first);
    r.src_pitch = hidden;
    r.src = slot(groups[0], 0) + first * hidden;
    if (rng.chance(40)) {
      r.dst = r.src;
      r.dst_pitch = r.src_pitch;
    } else {
      r.dst_pitch = hidden;
      r.dst = slot(groups[1], 0) + first * hidden;
    }
    // near the start of the free part, where parameter loads land too
    uint32_t places = std::min<uint32_t>((ref::kParamBytes - 0x200 - hidden) / 32 + 1, 64);
    r.gamma = 0x200 + 32 * rng.below(places);
    r.beta = 0x200 + 32 * rng.below(places);
    r.shift = rng.below(64);
    program.push_back(ref::make_layernorm(r));
  }

  void add_random(unsigned count, uint32_t max_k, uint32_t max_n) {
    for (unsigned i = 0; i < count; ++i) {
      // a quarter of the steps are attention and row steps, the rest keep
      // the mix of the GEMM programs
      if (attention && rng.chance(25)) {
        unsigned kind = rng.below(6);
        if (kind < 2)
          add_attention(true);
        else if (kind < 4)
          add_attention(false);
        else if (kind < 5 && (ref::kHasSoftmax || !built_only))
          add_softmax();
        else if (kind == 5 && (ref::kHasLayernorm || !built_only))
          add_layernorm();
        else
          add_attention(rng.chance(50));
        continue;
      }
      unsigned pick = rng.below(100);
      if (pick < 25)
        add_load();
      else if (pick < 35)
        add_param();
      else if (pick < 65)
        add_gemm(max_k, max_n);
      else if (pick < 88)
        add_store();
      else
        program.push_back(ref::make_plain(ref::kOpBoundary));
    }
    program.push_back(ref::make_plain(ref::kOpEnd));
  }

  // words after END are fetched ahead but never decoded
  void add_tail(unsigned count) {
    for (unsigned i = 0; i < count; ++i) {
      Instr junk;
      for (uint32_t& word : junk.w) word = static_cast<uint32_t>(rng.next());
      program.push_back(junk);
    }
  }
};

// one field of one instruction is broken
void corrupt(smn::Random& rng, Instr& in) {
  unsigned pick = rng.below(18);
  switch (pick) {
    case 15: in.w[11] = (in.w[11] & ~0x3ffu) | 0x3ff; break;
    case 16: in.w[6] += 4; break;
    case 17: in.w[0] = (in.w[0] & ~0xffu) | (rng.chance(50) ? ref::kOpSoftmax : ref::kOpAv); break;
    case 0: in.w[0] = (in.w[0] & ~0xffu) | 0x77; break;
    case 1: in.w[0] |= 1u << (16 + rng.below(16)); break;
    case 2: in.w[15] |= 1u << rng.below(32); break;
    case 3: in.w[3] |= 8; break;
    case 4: in.w[1] |= 16; break;
    case 5: in.w[0] = (in.w[0] & ~0xffu) | ref::kOpQk; break;
    case 6: in.w[0] = (in.w[0] & ~0xffu) | ref::kOpLayernorm; break;
    case 7: in.w[4] &= 0xffff; break;
    case 8: in.w[6] = (in.w[6] & 0xffff0000u) | 48; break;
    case 9: in.w[0] |= 0x300; break;
    case 10: in.w[10] = 0; break;
    case 11: in.w[4] = in.w[3]; break;
    case 12: in.w[3] = 0x20000; break;
    case 13: in.w[7] = (in.w[7] & 0xffff0000u) | 32; break;
    default: in.w[9] |= 1u << 30; break;
  }
}

uint64_t pick_prog_addr(smn::Random& rng) {
  uint64_t page = 0x300000000ull + 0x1000ull * rng.below(64);
  return page + 0x1000 - 64ull * rng.below(8) - (rng.chance(50) ? 0 : 0x400);
}

uint32_t pick_seq_len(smn::Random& rng) {
  static const uint32_t big[] = {8, 13, 40, 64, 65, 69, 100, 130, 134, 200};
  static const uint32_t small[] = {8, 13, 40, 64};
  if (ref::kSpadDepth >= 1024) return big[rng.below(10)];
  return small[rng.below(4)];
}

// head sizes from 4 to 1,024, with the whole layer of L rows in one group
void pick_shape(smn::Random& rng, Harness::JobSetup& job) {
  static const uint32_t shapes[][2] = {{64, 16},  {256, 4}, {576, 16}, {192, 3}, {128, 2},
                                       {1024, 1}, {320, 10}, {64, 1},  {512, 8}, {256, 8}};
  for (;;) {
    const uint32_t* pick = shapes[rng.below(10)];
    if (job.seq_len * pick[0] > 64 * ref::kSpadDepth) continue;
    job.hidden = pick[0];
    job.heads = pick[1];
    return;
  }
}

uint32_t max_dim() { return ref::kNumPe <= 8 || ref::kPeMults <= 8 ? 64 : 128; }

// tests

void test_directed(Harness& h, smn::Report& r) {
  Harness::JobSetup job;
  job.seq_len = ref::kSpadDepth >= 1024 ? 200 : 64;
  job.prog_addr = 0x400000fc0ull;
  Builder b{h.rng(), job.seq_len, {}, 0};
  ref::GemmArgs g;
  g.k = 64;
  g.n = 128;
  g.x_pitch = 64;
  g.y_pitch = 128;
  g.x = 0x40000;
  g.y = 0x60000;
  g.r = 0x80000;
  g.weights = 0x2000000000ull;
  g.tag = 0x1234;
  g.factor = 0x12345678;
  g.shift = 7;
  g.sub_blocks = 3;
  g.gelu = true;
  b.program.push_back(ref::make_param(0x1000000000ull, 0, 256));
  b.program.push_back(ref::make_load(0x1000010000ull, 0x40000, 64, job.seq_len, 64, 64));
  b.program.push_back(ref::make_gemm(g));
  b.program.push_back(ref::make_plain(ref::kOpBoundary));
  ref::GemmArgs g2 = g;
  g2.gelu = false;
  g2.residual = true;
  g2.x = 0x60000;
  g2.y = 0xa0000;
  g2.r = 0x40000;
  g2.k = 128;
  g2.n = 64;
  g2.x_pitch = 128;
  g2.y_pitch = 64;
  g2.sub_blocks = 1;
  g2.rscale = 200;
  g2.rshift = 5;
  g2.weights = 0x2000100000ull;
  g2.tag = 0xbeef;
  b.program.push_back(ref::make_gemm(g2));
  b.program.push_back(ref::make_store(0x1000020000ull, 0xa0000, 64, job.seq_len, 64, 64));
  b.program.push_back(ref::make_load(0x1000020000ull, 0xc0000, 64, job.seq_len, 64, 64));
  b.program.push_back(ref::make_plain(ref::kOpEnd));
  job.program = b.program;
  // END is the last instruction, and the memory after it answers with an error
  Harness::Outcome outcome = h.run_job(job, false);
  r.check(outcome == Harness::Outcome::kEnd, "directed program did not end");
  r.check(h.plan().tiles.size() > 0, "directed program produced no tile commands");
}

void test_random(Harness& h, smn::Report& r, unsigned jobs, bool faults) {
  unsigned ended = 0, evented = 0;
  for (unsigned j = 0; j < jobs && r.ok(); ++j) {
    Harness::JobSetup job;
    job.seq_len = pick_seq_len(h.rng());
    job.prog_addr = pick_prog_addr(h.rng());
    pick_shape(h.rng(), job);
    Builder b{h.rng(), job.seq_len, {}, 0, job.hidden, job.heads, true};
    b.add_random(4 + h.rng().below(10), max_dim(), max_dim());
    if (faults && h.rng().chance(60)) {
      size_t victim = h.rng().below(static_cast<uint32_t>(b.program.size() - 1));
      corrupt(h.rng(), b.program[victim]);
    }
    b.add_tail(h.rng().below(20));
    job.program = b.program;
    Harness::Outcome outcome = h.run_job(job, false);
    if (outcome == Harness::Outcome::kEnd) ++ended;
    if (outcome == Harness::Outcome::kEvent) ++evented;
    bool want_event = h.plan().code != ref::kEvNone;
    r.check(want_event ? outcome == Harness::Outcome::kEvent : outcome == Harness::Outcome::kEnd,
            "job %u: outcome %d, expected %s", j, static_cast<int>(outcome), want_event ? "an event" : "END");
    h.idle_cycles(h.rng().below(5));
  }
  std::printf("jobs %u, ended %u, rejected %u\n", jobs, ended, evented);
  std::printf("tiles 8x4 %" PRIu64 ", QK %" PRIu64 ", AV %" PRIu64 ", softmax steps %" PRIu64
              ", layer-norm steps %" PRIu64 "\n",
              h.tiles_taken[0], h.tiles_taken[1], h.tiles_taken[2], h.softmax_taken, h.layernorm_taken);
  r.check(ended > 0, "no job ended");
  r.check(h.tiles_taken[1] > 0 && h.tiles_taken[2] > 0, "no QK or no AV tile command was taken");
  if (faults) r.check(evented > 0, "no job was rejected");
}

void test_abort(Harness& h, smn::Report& r, unsigned jobs) {
  unsigned restarts = 0;
  for (unsigned j = 0; j < jobs && r.ok(); ++j) {
    Harness::JobSetup job;
    job.seq_len = pick_seq_len(h.rng());
    job.prog_addr = pick_prog_addr(h.rng());
    pick_shape(h.rng(), job);
    Builder b{h.rng(), job.seq_len, {}, 0, job.hidden, job.heads, true, true};
    // an early BOUNDARY gives most restarts a checkpoint past zero
    b.add_random(6 + h.rng().below(10), max_dim(), max_dim());
    bool late = j % 3 == 2;
    if (late) {
      // a one-row load and a BOUNDARY, then an abort long after them
      b.program.insert(b.program.begin(), ref::make_plain(ref::kOpBoundary));
      b.program.insert(b.program.begin(), ref::make_load(0x1000000000ull, 0x40000, 32, 1, 32, 32));
    } else {
      b.program.insert(b.program.begin() + 1 + h.rng().below(3), ref::make_plain(ref::kOpBoundary));
    }
    b.add_tail(h.rng().below(10));
    job.program = b.program;
    if (late) {
      job.abort_after = static_cast<int>(800 + h.rng().below(2000));
    } else if (h.rng().chance(50)) {
      job.error_beat = static_cast<int>(h.rng().below(static_cast<uint32_t>(2 * job.program.size())));
    } else {
      job.abort_after = static_cast<int>(200 + h.rng().below(3000));
    }
    Harness::Outcome outcome = h.run_job(job, true);
    r.check(outcome == Harness::Outcome::kEnd, "job %u: restarted job did not end (outcome %d)", j,
            static_cast<int>(outcome));
    ++restarts;
  }
  std::printf("jobs %u, restarts %u, from a later checkpoint %u, fetch errors %u\n", restarts, h.restarts,
              h.restarts_past_zero, h.fetch_errors);
  r.check(h.restarts_past_zero > 0, "no restart from a checkpoint past zero");
  r.check(h.fetch_errors > 0, "no program fetch error was injected");
}

// a fault that reaches the error manager with job_end is retried, so the job runs again
void test_end_abort(Harness& h, smn::Report& r, unsigned jobs) {
  for (unsigned j = 0; j < jobs && r.ok(); ++j) {
    Harness::JobSetup job;
    job.seq_len = pick_seq_len(h.rng());
    job.prog_addr = pick_prog_addr(h.rng());
    pick_shape(h.rng(), job);
    Builder b{h.rng(), job.seq_len, {}, 0, job.hidden, job.heads, true};
    b.add_random(3 + h.rng().below(6), max_dim(), max_dim());
    if (h.rng().chance(50)) b.program.insert(b.program.begin() + 1, ref::make_plain(ref::kOpBoundary));
    b.add_tail(h.rng().below(4));
    job.program = b.program;
    job.abort_at_end = true;
    Harness::Outcome outcome = h.run_job(job, true);
    r.check(outcome == Harness::Outcome::kEnd, "job %u: job aborted at its end did not end again (outcome %d)", j,
            static_cast<int>(outcome));
  }
  std::printf("jobs %u, aborted at the end %u, restarts %u\n", jobs, h.end_aborts, h.restarts);
  r.check(h.end_aborts == jobs, "%u of %u jobs aborted at their end", h.end_aborts, jobs);
}

// an abort in the cycle after job_start belongs to that job: without a
// restart the job is dropped, with one it runs from instruction 0
void test_start_abort(Harness& h, smn::Report& r, unsigned jobs) {
  unsigned dropped = 0, rerun = 0;
  for (unsigned j = 0; j < jobs && r.ok(); ++j) {
    Harness::JobSetup job;
    job.seq_len = pick_seq_len(h.rng());
    job.prog_addr = pick_prog_addr(h.rng());
    pick_shape(h.rng(), job);
    Builder b{h.rng(), job.seq_len, {}, 0, job.hidden, job.heads, true};
    b.add_random(2 + h.rng().below(6), max_dim(), max_dim());
    job.program = b.program;
    job.abort_after = 0;
    bool restart = j % 2 == 1;
    Harness::Outcome outcome = h.run_job(job, restart);
    if (restart) {
      ++rerun;
      bool want_event = h.plan().code != ref::kEvNone;
      r.check(outcome == (want_event ? Harness::Outcome::kEvent : Harness::Outcome::kEnd),
              "job %u: restarted job ended with outcome %d", j, static_cast<int>(outcome));
    } else {
      ++dropped;
      r.check(outcome == Harness::Outcome::kAborted, "job %u: outcome %d, expected the abort", j,
              static_cast<int>(outcome));
      r.check(h.stays_quiet(300), "job %u: the unit ran a job whose abort ended without a restart", j);
    }
  }
  std::printf("jobs dropped %u, run again %u\n", dropped, rerun);
}

void test_reset(Harness& h, smn::Report& r, unsigned jobs) {
  for (unsigned j = 0; j < jobs && r.ok(); ++j) {
    Harness::JobSetup job;
    job.seq_len = pick_seq_len(h.rng());
    job.prog_addr = pick_prog_addr(h.rng());
    pick_shape(h.rng(), job);
    Builder b{h.rng(), job.seq_len, {}, 0, job.hidden, job.heads, true};
    b.add_random(6 + h.rng().below(8), max_dim(), max_dim());
    job.program = b.program;
    job.reset_after = static_cast<int>(20 + h.rng().below(2000));
    h.run_job(job, false);
    // a job starts in the first cycle after the reset
    job.reset_after = -1;
    Harness::Outcome outcome = h.run_job(job, false);
    r.check(outcome == Harness::Outcome::kEnd, "job %u after reset did not end", j);
  }
}

// one case per rule of the attention and row steps and of the rows field,
// each with the event the specification gives it
template <typename Case>
void add_step_cases(std::vector<Case>& cases) {
  const uint8_t ok = ref::kEvNone, bad = ref::kEvBadInstr;
  const uint8_t softmax_ok = ref::kHasSoftmax ? ok : ref::kEvNotBuilt;
  const uint8_t layernorm_ok = ref::kHasLayernorm ? ok : ref::kEvNotBuilt;
  const uint32_t seq = 16;
  auto add = [&](const char* name, const Instr& in, uint8_t expect, uint32_t seq_len = 16, uint32_t hidden = 256,
                 uint32_t heads = 4) {
    Case c{name, {ref::make_plain(ref::kOpBoundary), in, ref::make_plain(ref::kOpEnd)}, seq_len, expect};
    c.hidden = hidden;
    c.heads = heads;
    cases.push_back(c);
  };
  auto with = [](Instr in, int word, uint32_t value) {
    in.w[word] = value;
    return in;
  };
  auto with_or = [](Instr in, int word, uint32_t value) {
    in.w[word] |= value;
    return in;
  };

  // QK: Q 16 x 256 in group 2, K in group 3, S 16 x 32 in group 4
  ref::AttnArgs qk;
  qk.a = 0x40000;
  qk.b = 0x60000;
  qk.c = 0x80000;
  qk.head = 64;
  qk.pitch_lo = 256;
  qk.pitch_hi = 32;
  qk.factor = 0x4000;
  qk.shift = 12;
  auto make_qk = [&](const ref::AttnArgs& t) { return ref::make_attention(ref::kOpQk, t); };
  auto qk_with = [&](std::function<void(ref::AttnArgs&)> change) {
    ref::AttnArgs t = qk;
    change(t);
    return make_qk(t);
  };
  add("QK", make_qk(qk), ok);
  add("QK, Q in the middle of a word", qk_with([](ref::AttnArgs& t) { t.a += 4; }), ok);
  add("QK, K in the middle of a word", qk_with([](ref::AttnArgs& t) { t.b += 0x24; }), ok);
  add("QK, head of five words",
      qk_with([](ref::AttnArgs& t) {
        t.head = 36;
        t.pitch_lo = 576;
        t.a += 3 * 36;
        t.b += 5 * 36;
      }),
      ok, seq, 576, 16);
  add("QK, head size 4", qk_with([](ref::AttnArgs& t) {
        t.head = 4;
        t.pitch_lo = 64;
        t.a += 60;
      }),
      ok, seq, 64, 16);
  add("QK, head size 1,024", qk_with([](ref::AttnArgs& t) {
        t.head = 1024;
        t.pitch_lo = 1024;
      }),
      ok, seq, 1024, 1);
  add("QK, three heads", qk_with([](ref::AttnArgs& t) { t.pitch_lo = 192; }), ok, seq, 192, 3);
  add("QK, rows equal to L", qk_with([](ref::AttnArgs& t) { t.rows = seq; }), ok);
  add("QK, one row", qk_with([](ref::AttnArgs& t) { t.rows = 1; }), ok);
  add("QK, rows past L", qk_with([](ref::AttnArgs& t) { t.rows = seq + 1; }), bad);
  add("QK, reserved bit above the rows", with_or(make_qk(qk), 11, 1u << 10), bad);
  add("QK, flag", with_or(make_qk(qk), 0, 0x100), bad);
  add("QK, word 0 high half", with_or(make_qk(qk), 0, 1u << 20), bad);
  add("QK, word 1", with(make_qk(qk), 1, 32), bad);
  add("QK, word 2", with(make_qk(qk), 2, 1), bad);
  add("QK, word 10", with(make_qk(qk), 10, 1), bad);
  add("QK, word 12", with(make_qk(qk), 12, 1), bad);
  add("QK, word 15", with(make_qk(qk), 15, 1u << 31), bad);
  add("QK, address bit 21", with_or(make_qk(qk), 3, 1u << 21), bad);
  add("QK, head size high half", with_or(make_qk(qk), 6, 1u << 16), bad);
  add("QK, shift reserved bit", with_or(make_qk(qk), 9, 0x40), bad);
  add("QK, Q not a multiple of 4", qk_with([](ref::AttnArgs& t) { t.a += 2; }), bad);
  add("QK, K not a multiple of 4", qk_with([](ref::AttnArgs& t) { t.b += 1; }), bad);
  add("QK, S not a multiple of 32", qk_with([](ref::AttnArgs& t) { t.c += 4; }), bad);
  add("QK, Q and K pitch not a multiple of 32", qk_with([](ref::AttnArgs& t) { t.pitch_lo = 272; }), bad);
  add("QK, S pitch not a multiple of 32", qk_with([](ref::AttnArgs& t) { t.pitch_hi = 48; }), bad);
  add("QK, Q and K pitch below the head", qk_with([](ref::AttnArgs& t) { t.pitch_lo = 32; }), bad);
  add("QK, S pitch below L", make_qk(qk), bad, 40);
  add("QK, head size not hidden over heads", qk_with([](ref::AttnArgs& t) { t.head = 32; }), bad);
  add("QK, S over Q", qk_with([](ref::AttnArgs& t) { t.c = 0x40100; }), bad);
  add("QK, S over K", qk_with([](ref::AttnArgs& t) { t.c = 0x60f20; }), bad);
  add("QK, S right after Q", qk_with([](ref::AttnArgs& t) { t.c = 0x40f40; }), ok);
  add("QK, S right after a mid-word Q of one row", qk_with([](ref::AttnArgs& t) {
        t.a = 0x40004;
        t.rows = 1;
        t.c = 0x40060;
      }),
      ok);
  add("QK, S on the last word of a mid-word Q of one row", qk_with([](ref::AttnArgs& t) {
        t.a = 0x40004;
        t.rows = 1;
        t.c = 0x40040;
      }),
      bad);
  add("QK, Q below the activations", qk_with([](ref::AttnArgs& t) { t.a = 0x3fffc; }), bad);
  add("QK, K past the activations", qk_with([](ref::AttnArgs& t) { t.b = 0xfffc0; }), bad);
  // the last K byte sits in row 312 of its group
  add("QK, K past the rows of a small build", qk_with([](ref::AttnArgs& t) { t.b = 0x63f00; }),
      ref::kSpadDepth <= 312 ? ref::kEvNoFit : ok);

  // AV: P 16 x 32 in group 4, V in group 3, O in group 5
  ref::AttnArgs av;
  av.a = 0x80000;
  av.b = 0x60000;
  av.c = 0xa0000;
  av.head = 64;
  av.pitch_lo = 32;
  av.pitch_hi = 256;
  av.factor = 0x100;
  av.shift = 8;
  auto make_av = [&](const ref::AttnArgs& t) { return ref::make_attention(ref::kOpAv, t); };
  auto av_with = [&](std::function<void(ref::AttnArgs&)> change) {
    ref::AttnArgs t = av;
    change(t);
    return make_av(t);
  };
  add("AV", make_av(av), ok);
  add("AV, O and V in the middle of a word", av_with([](ref::AttnArgs& t) {
        t.b += 4;
        t.c += 0x44;
      }),
      ok);
  add("AV, head of five words",
      av_with([](ref::AttnArgs& t) {
        t.head = 36;
        t.pitch_hi = 576;
        t.b += 7 * 36;
        t.c += 9 * 36;
      }),
      ok, seq, 576, 16);
  add("AV, head size 4", av_with([](ref::AttnArgs& t) {
        t.head = 4;
        t.pitch_hi = 64;
        t.c += 12;
      }),
      ok, seq, 64, 16);
  add("AV, rows past L", av_with([](ref::AttnArgs& t) { t.rows = seq + 1; }), bad);
  add("AV, three rows", av_with([](ref::AttnArgs& t) { t.rows = 3; }), ok);
  add("AV, word 2", with(make_av(av), 2, 1u << 8), bad);
  add("AV, word 13", with(make_av(av), 13, 4), bad);
  add("AV, P not a multiple of 32", av_with([](ref::AttnArgs& t) { t.a += 4; }), bad);
  add("AV, V not a multiple of 4", av_with([](ref::AttnArgs& t) { t.b += 2; }), bad);
  add("AV, O not a multiple of 4", av_with([](ref::AttnArgs& t) { t.c += 3; }), bad);
  add("AV, P pitch below L", make_av(av), bad, 40);
  add("AV, V and O pitch below the head", av_with([](ref::AttnArgs& t) { t.pitch_hi = 32; }), bad);
  add("AV, head size not hidden over heads", av_with([](ref::AttnArgs& t) { t.head = 128; }), bad);
  add("AV, O over P", av_with([](ref::AttnArgs& t) { t.c = 0x80100; }), bad);
  add("AV, O over V", av_with([](ref::AttnArgs& t) { t.c = 0x60040; }), bad);
  add("AV, O right after V", av_with([](ref::AttnArgs& t) { t.c = 0x60f40; }), ok);
  add("AV, O past the activations", av_with([](ref::AttnArgs& t) { t.c = 0xff100; }), bad);

  // SOFTMAX: S 16 x 32 in group 4, P in group 5
  ref::RowArgs sx;
  sx.src = 0x80000;
  sx.dst = 0xa0000;
  sx.src_pitch = 32;
  sx.dst_pitch = 32;
  auto sx_with = [&](std::function<void(ref::RowArgs&)> change) {
    ref::RowArgs t = sx;
    change(t);
    return ref::make_softmax(t);
  };
  add("SOFTMAX", ref::make_softmax(sx), softmax_ok);
  add("SOFTMAX in place", sx_with([](ref::RowArgs& t) { t.dst = t.src; }), softmax_ok);
  add("SOFTMAX, five rows", sx_with([](ref::RowArgs& t) { t.rows = 5; }), softmax_ok);
  add("SOFTMAX in place with another pitch", sx_with([](ref::RowArgs& t) {
        t.dst = t.src;
        t.dst_pitch = 64;
      }),
      bad);
  add("SOFTMAX, P over S", sx_with([](ref::RowArgs& t) { t.dst = 0x80020; }), bad);
  add("SOFTMAX, S not a multiple of 32", sx_with([](ref::RowArgs& t) { t.src += 16; }), bad);
  add("SOFTMAX, pitch not a multiple of 32", sx_with([](ref::RowArgs& t) { t.dst_pitch = 40; }), bad);
  add("SOFTMAX, pitch below L", ref::make_softmax(sx), bad, 40);
  add("SOFTMAX, word 5", with(ref::make_softmax(sx), 5, 0x40000), bad);
  add("SOFTMAX, word 8", with(ref::make_softmax(sx), 8, 1), bad);
  add("SOFTMAX, word 9", with(ref::make_softmax(sx), 9, 1), bad);
  add("SOFTMAX, flag", with_or(ref::make_softmax(sx), 0, 0x200), bad);
  add("SOFTMAX, rows past L", sx_with([](ref::RowArgs& t) { t.rows = seq + 1; }), bad);
  add("SOFTMAX, P past the activations", sx_with([](ref::RowArgs& t) { t.dst = 0xfff00; }), bad);
  // the last S byte sits in row 263 of its group
  add("SOFTMAX past the rows of a small build", sx_with([](ref::RowArgs& t) { t.src = 0x84000; }),
      !ref::kHasSoftmax ? ref::kEvNotBuilt : ref::kSpadDepth <= 263 ? ref::kEvNoFit : ok);

  // LAYERNORM: 16 x 256 from group 2 to group 3, gamma and beta in the free part
  ref::RowArgs ln;
  ln.src = 0x40000;
  ln.dst = 0x60000;
  ln.src_pitch = 256;
  ln.dst_pitch = 256;
  ln.gamma = 0x200;
  ln.beta = 0x300;
  ln.shift = 20;
  auto ln_with = [&](std::function<void(ref::RowArgs&)> change) {
    ref::RowArgs t = ln;
    change(t);
    return ref::make_layernorm(t);
  };
  add("LAYERNORM", ref::make_layernorm(ln), layernorm_ok);
  add("LAYERNORM in place", ln_with([](ref::RowArgs& t) { t.dst = t.src; }), layernorm_ok);
  add("LAYERNORM, gamma at the end of the store", ln_with([](ref::RowArgs& t) { t.gamma = 16384 - 256; }),
      layernorm_ok);
  add("LAYERNORM, beta past the store", ln_with([](ref::RowArgs& t) { t.beta = 16384 - 224; }), bad);
  add("LAYERNORM, gamma not a multiple of 32", ln_with([](ref::RowArgs& t) { t.gamma = 0x210; }), bad);
  add("LAYERNORM, gamma bit 14", with_or(ref::make_layernorm(ln), 5, 1u << 14), bad);
  add("LAYERNORM, destination over the source", ln_with([](ref::RowArgs& t) { t.dst = 0x40100; }), bad);
  add("LAYERNORM, pitch below H", ln_with([](ref::RowArgs& t) { t.src_pitch = 224; }), bad);
  add("LAYERNORM, word 8", with(ref::make_layernorm(ln), 8, 1), bad);
  add("LAYERNORM, shift reserved bit", with_or(ref::make_layernorm(ln), 9, 1u << 8), bad);
  add("LAYERNORM, rows past L", ln_with([](ref::RowArgs& t) { t.rows = seq + 1; }), bad);
  add("LAYERNORM, hidden 64", ln_with([](ref::RowArgs& t) {
        t.src_pitch = 64;
        t.dst_pitch = 96;
      }),
      layernorm_ok, seq, 64, 1);

  // GEMM rows
  ref::GemmArgs g;
  g.x = 0x40000;
  g.y = 0x60000;
  g.k = 64;
  g.n = 64;
  g.x_pitch = 64;
  g.y_pitch = 64;
  g.weights = 0x2000000000ull;
  auto gemm_with = [&](std::function<void(ref::GemmArgs&)> change) {
    ref::GemmArgs t = g;
    change(t);
    return ref::make_gemm(t);
  };
  uint8_t gemm_ok = (64 % ref::kPeMults || 64 % ref::kNumPe) ? ref::kEvNoFit : ok;
  add("GEMM of five rows", gemm_with([](ref::GemmArgs& t) { t.rows = 5; }), gemm_ok);
  add("GEMM of five rows from row 3", gemm_with([](ref::GemmArgs& t) {
        t.rows = 5;
        t.x += 3 * 64;
        t.y += 3 * 64;
      }),
      gemm_ok);
  add("GEMM, rows past L", gemm_with([](ref::GemmArgs& t) { t.rows = seq + 1; }), bad);
  add("GEMM, reserved bit above the rows", with_or(ref::make_gemm(g), 11, 1u << 12), bad);
  add("GEMM, word 12", with(ref::make_gemm(g), 12, 1), bad);
  // Y overlaps X only in rows that a step of five rows does not reach
  add("GEMM, Y after the rows of X", gemm_with([](ref::GemmArgs& t) {
        t.rows = 5;
        t.y = 0x40000 + 5 * 64;
      }),
      gemm_ok);
}

// each case names the event the specification gives it
void test_errors(Harness& h, smn::Report& r) {
  struct Case {
    const char* name;
    std::vector<Instr> program;
    uint32_t seq_len;
    uint8_t expect;
    uint32_t hidden = 256;
    uint32_t heads = 4;
  };
  std::vector<Case> cases;
  ref::GemmArgs big;
  big.k = 4096;
  big.n = 64;
  big.x_pitch = 4096;
  big.y_pitch = 64;
  big.x = 0x40000;
  big.y = 0xa0000;
  big.sub_blocks = 2;
  big.weights = 0x2000000000ull;
  cases.push_back({"sub-stage larger than a half",
                   {ref::make_load(0x1000000000ull, 0x40000, 32, 8, 32, 32), ref::make_gemm(big),
                    ref::make_plain(ref::kOpEnd)},
                   8,
                   static_cast<uint8_t>(ref::kNumPe == 32 || ref::kSpadDepth < 2048 ? ref::kEvNoFit : ref::kEvNone)});
  cases.push_back({"rows past the build",
                   {ref::make_load(0x1000000000ull, 0x40000 + 0x10000, 32, 8, 32, 32), ref::make_plain(ref::kOpEnd)},
                   8,
                   static_cast<uint8_t>(ref::kSpadDepth <= 1024 ? ref::kEvNoFit : ref::kEvNone)});
  cases.push_back({"program without END",
                   {ref::make_load(0x1000000000ull, 0x40000, 32, 8, 32, 32), ref::make_plain(ref::kOpBoundary)},
                   8,
                   ref::kEvBadInstr});
  Instr flagged = ref::make_plain(ref::kOpBoundary);
  flagged.w[0] |= 0x100;
  cases.push_back({"flags on a barrier", {flagged, ref::make_plain(ref::kOpEnd)}, 8, ref::kEvBadInstr});
  cases.push_back({"store outside the activations",
                   {ref::make_store(0x1000000000ull, 0xfffe0, 64, 1, 64, 64), ref::make_plain(ref::kOpEnd)},
                   8,
                   ref::kEvBadInstr});
  cases.push_back({"parameter copy past the store",
                   {ref::make_param(0x1000000000ull, 16352, 64), ref::make_plain(ref::kOpEnd)},
                   8,
                   ref::kEvBadInstr});
  ref::GemmArgs overlap;
  overlap.x = 0x40000;
  overlap.y = 0x40000 + 64 * 8;
  overlap.k = 64;
  overlap.n = 64;
  overlap.x_pitch = 64;
  overlap.y_pitch = 64;
  overlap.sub_blocks = 1;
  cases.push_back({"output over the input", {ref::make_gemm(overlap), ref::make_plain(ref::kOpEnd)}, 16,
                   ref::kEvBadInstr});
  cases.push_back({"memory range past 2^40",
                   {ref::make_load(0xffffffffe0ull, 0x40000, 64, 1, 64, 64), ref::make_plain(ref::kOpEnd)},
                   8,
                   ref::kEvBadInstr});
  ref::GemmArgs narrow = overlap;
  narrow.y = 0x80000;
  narrow.k = 128;
  narrow.x_pitch = 96;
  cases.push_back({"input pitch below K", {ref::make_gemm(narrow), ref::make_plain(ref::kOpEnd)}, 16,
                   ref::kEvBadInstr});
  ref::GemmArgs thin = overlap;
  thin.y = 0x80000;
  thin.y_pitch = 32;
  cases.push_back({"output pitch below N", {ref::make_gemm(thin), ref::make_plain(ref::kOpEnd)}, 16,
                   ref::kEvBadInstr});
  ref::GemmArgs both = overlap;
  both.y = 0x80000;
  both.gelu = both.residual = true;
  cases.push_back({"GELU with a residual", {ref::make_gemm(both), ref::make_plain(ref::kOpEnd)}, 16,
                   ref::kEvBadInstr});
  add_step_cases(cases);

  // END must wait for the fetches still in flight behind it
  for (int i = 0; i < 4; ++i) {
    std::vector<Instr> early{ref::make_plain(ref::kOpEnd)};
    for (int j = 0; j < 40; ++j) early.push_back(ref::make_plain(ref::kOpSoftmax));
    cases.push_back({"END ahead of a long program", early, 8, ref::kEvNone});
  }

  for (const Case& c : cases) {
    if (!r.ok()) break;
    Harness::JobSetup job;
    job.seq_len = c.seq_len;
    job.hidden = c.hidden;
    job.heads = c.heads;
    job.prog_addr = pick_prog_addr(h.rng());
    job.program = c.program;
    Harness::Outcome outcome = h.run_job(job, false);
    r.check_eq(h.plan().code, c.expect, c.name);
    if (c.expect == ref::kEvNone) {
      r.check(outcome == Harness::Outcome::kEnd, "%s: job did not end", c.name);
    } else {
      r.check(outcome == Harness::Outcome::kEvent && h.event_code() == c.expect, "%s: got event 0x%02x", c.name,
              h.event_code());
    }
    h.idle_cycles(3);
  }
}

void test_perf(Harness& h, smn::Report& r) {
  h.timing.fixed = true;
  h.timing.pf_latency_min = h.timing.pf_latency_max = 200;
  h.timing.wt_latency_min = h.timing.wt_latency_max = 200;
  h.timing.xfer_latency_min = h.timing.xfer_latency_max = 300;
  Harness::JobSetup job;
  job.seq_len = 64;
  job.prog_addr = 0x500000000ull;
  Builder b{h.rng(), job.seq_len, {}, 0};
  ref::GemmArgs g;
  g.k = 256;
  g.n = 256;
  g.x_pitch = 256;
  g.y_pitch = 256;
  g.x = 0x40000;
  g.y = 0x60000;
  g.weights = 0x2000000000ull;
  g.tag = 7;
  g.sub_blocks = 1;
  b.program.push_back(ref::make_load(0x1000000000ull, 0x40000, 256, 64, 256, 256));
  b.program.push_back(ref::make_gemm(g));
  g.x = 0x60000;
  g.y = 0x80000;
  g.weights = 0x2001000000ull;
  g.tag = 8;
  b.program.push_back(ref::make_gemm(g));
  b.program.push_back(ref::make_store(0x1000100000ull, 0x80000, 256, 64, 256, 256));
  b.program.push_back(ref::make_plain(ref::kOpEnd));
  job.program = b.program;
  Harness::Outcome outcome = h.run_job(job, false);
  r.check(outcome == Harness::Outcome::kEnd, "budget program did not end");
  double busy = h.gemm_cycles ? static_cast<double>(h.array_busy) / h.gemm_cycles : 0.0;
  std::printf("array busy %" PRIu64 " of %" PRIu64 " gemm cycles (%.1f%%)\n", h.array_busy, h.gemm_cycles,
              100.0 * busy);
  r.check(busy >= 0.95, "array busy %.3f of the GEMM cycles, below 0.95", busy);
}

// a store held back by a load or a GEMM is dispatched in the cycle after
// that step completes
void test_dispatch(Harness& h, smn::Report& r) {
  h.timing.fixed = true;
  h.timing.pf_latency_min = h.timing.pf_latency_max = 20;
  h.timing.wt_latency_min = h.timing.wt_latency_max = 40;
  h.timing.xfer_latency_min = h.timing.xfer_latency_max = 60;
  Harness::JobSetup job;
  job.seq_len = 16;
  job.prog_addr = 0x600000000ull;
  Builder b{h.rng(), job.seq_len, {}, 0};
  ref::GemmArgs g;
  g.k = 2 * ref::kPeMults;
  g.n = 2 * ref::kNumPe;
  g.x_pitch = 256;
  g.y_pitch = 256;
  g.x = 0x60000;
  g.y = 0x80000;
  g.weights = 0x2002000000ull;
  g.tag = 9;
  g.sub_blocks = 1;
  b.program.push_back(ref::make_load(0x1000200000ull, 0x40000, 256, 16, 256, 256));
  b.program.push_back(ref::make_store(0x1000300000ull, 0x40000, 256, 16, 256, 256));
  b.program.push_back(ref::make_load(0x1000400000ull, 0x60000, 256, 16, 256, 256));
  b.program.push_back(ref::make_gemm(g));
  b.program.push_back(ref::make_store(0x1000500000ull, 0x80000, 256, 16, 256, 256));
  b.program.push_back(ref::make_plain(ref::kOpEnd));
  job.program = b.program;
  Harness::Outcome outcome = h.run_job(job, false);
  r.check(outcome == Harness::Outcome::kEnd, "dispatch program did not end");
  if (r.check(h.store_waits.size() == 2, "%zu store commands seen, expected 2", h.store_waits.size())) {
    r.check(h.store_waits[0] == 1, "store after a load waited %" PRIu64 " cycles, expected 1", h.store_waits[0]);
    r.check(h.store_waits[1] == 1, "store after a GEMM waited %" PRIu64 " cycles, expected 1", h.store_waits[1]);
  }
}

// a GEMM of K and N of two tiles each over all L rows, in one sub-stage
ref::GemmArgs window_gemm(uint32_t x, uint32_t y, unsigned index) {
  ref::GemmArgs g;
  g.k = 2 * ref::kPeMults;
  g.n = 2 * ref::kNumPe;
  g.x_pitch = std::max<uint32_t>(g.k, 64);
  g.y_pitch = std::max<uint32_t>(g.n, 64);
  g.x = x;
  g.y = y;
  g.weights = 0x2004000000ull + 0x100000ull * index;
  g.tag = 0x40 + index;
  g.sub_blocks = 2;
  g.factor = 0x10000;
  g.shift = 16;
  return g;
}

// the steps' cycles of one scheduling case, with the case named in every check
struct Sched {
  Harness& h;
  smn::Report& r;
  const char* name;
  int64_t start(int i) const { return h.times().at(i).start; }
  int64_t done(int i) const { return h.times().at(i).done; }
  int64_t read(int i) const { return h.times().at(i).read; }
  int64_t weights(int i) const { return h.times().at(i).weights; }
  void before(const char* what, int64_t a, int64_t b) {
    r.check(a >= 0 && b >= 0 && a < b, "%s: %s (%" PRId64 " before %" PRId64 ")", name, what, a, b);
  }
};

Harness::Outcome run_case(Harness& h, const std::vector<Instr>& program, std::map<int, unsigned> slow,
                          unsigned abort_on_weights = 0) {
  Harness::JobSetup job;
  job.seq_len = 16;
  job.hidden = 256;
  job.heads = 4;
  job.prog_addr = 0x610000000ull;
  job.program = program;
  job.abort_on_weights = abort_on_weights;
  h.slow = slow;
  Harness::Outcome outcome = h.run_job(job, abort_on_weights != 0);
  h.slow.clear();
  h.idle_cycles(4);
  return outcome;
}

// the start rules of the window, each case with fixed latencies and one or
// two slow steps whose wait shows at the ports
void test_window(Harness& h, smn::Report& r) {
  h.timing.fixed = true;
  h.timing.pf_latency_min = h.timing.pf_latency_max = 20;
  h.timing.wt_latency_min = h.timing.wt_latency_max = 40;
  h.timing.xfer_latency_min = h.timing.xfer_latency_max = 60;
  const uint32_t g2 = 0x40000, g3 = 0x60000, g4 = 0x80000, g5 = 0xa0000, g6 = 0xc0000, g7 = 0xe0000;
  const unsigned slow = 400;
  auto mem = [](unsigned i) { return 0x1000600000ull + 0x10000ull * i; };
  auto load = [&](unsigned m, uint32_t spad) { return ref::make_load(mem(m), spad, 64, 16, 64, 64); };
  auto store = [&](uint32_t spad, unsigned m) { return ref::make_store(mem(m), spad, 64, 16, 64, 64); };
  auto row = [](uint32_t src, uint32_t dst, uint32_t pitch) {
    ref::RowArgs a;
    a.src = src;
    a.dst = dst;
    a.src_pitch = a.dst_pitch = pitch;
    a.gamma = 0x200;
    a.beta = 0x300;
    a.shift = 8;
    return a;
  };
  const Instr end = ref::make_plain(ref::kOpEnd);

  // steps of other ports start past a waiting one, each port in order
  {
    Sched c{h, r, "ports"};
    std::vector<Instr> p = {load(0, g2),
                            ref::make_softmax(row(g3, g4, 32)),
                            ref::make_gemm(window_gemm(g2, g5, 0)),
                            load(1, g6),
                            store(g5, 2),
                            ref::make_layernorm(row(g6, g7, 256)),
                            end};
    r.check(run_case(h, p, {{0, slow}}) == Harness::Outcome::kEnd, "ports: job did not end");
    c.before("an independent SOFTMAX starts while the LOAD ahead of it runs", c.start(1), c.done(0));
    c.before("a GEMM reading the LOAD's rows waits for it", c.done(0), c.start(2));
    c.before("the next LOAD is handed to the DMA while the first runs", c.start(3), c.done(0));
    c.before("a LAYERNORM on the second LOAD's rows starts ahead of the waiting GEMM", c.start(5), c.start(2));
    c.before("a STORE of the GEMM's output waits for the GEMM", c.done(2), c.start(4));
  }

  // a LOAD over rows that a waiting SOFTMAX reads, and a LAYERNORM over
  // rows that it writes, wait for it, while an independent GEMM passes all three
  {
    Sched c{h, r, "conflicts"};
    std::vector<Instr> p = {load(0, g2),
                            ref::make_softmax(row(g2, g4, 32)),
                            load(1, g2),
                            ref::make_layernorm(row(g5, g4, 256)),
                            ref::make_gemm(window_gemm(g6, g7, 6)),
                            end};
    r.check(run_case(h, p, {{0, slow}}) == Harness::Outcome::kEnd, "conflicts: job did not end");
    c.before("a SOFTMAX reading the LOAD's rows waits for it", c.done(0), c.start(1));
    c.before("a LOAD over the waiting SOFTMAX's source waits for the SOFTMAX", c.done(1), c.start(2));
    c.before("a LAYERNORM over the SOFTMAX's output waits for the SOFTMAX", c.done(1), c.start(3));
    c.before("an independent GEMM starts while the three wait", c.start(4), c.done(0));
  }

  // a STORE waiting on a GEMM lets the next chunk's LOAD and weights pass,
  // and the chunk's GEMM reuses the spill buffer once the STORE has read it
  {
    Sched c{h, r, "spill"};
    std::vector<Instr> p = {load(0, g2),
                            ref::make_gemm(window_gemm(g2, g3, 1)),
                            store(g3, 1),
                            load(2, g4),
                            ref::make_gemm(window_gemm(g4, g3, 2)),
                            store(g3, 1),
                            load(1, g5),
                            load(4, g6),
                            store(g7, 4),
                            end};
    r.check(run_case(h, p, {{2, slow}, {7, slow}}) == Harness::Outcome::kEnd, "spill: job did not end");
    c.before("the next chunk's LOAD starts while the STORE waits on the GEMM", c.start(3), c.start(2));
    c.before("the next GEMM's weights load while the STORE waits", c.weights(4), c.start(2));
    c.before("the spill buffer is written only after the STORE has read it", c.read(2) - 1, c.start(4));
    c.before("the spill buffer is reused before the STORE's write responses", c.start(4), c.done(2));
    c.before("a STORE to the same memory waits for the first one's responses", c.done(2), c.start(5));
    c.before("a LOAD of stored memory waits for the STORE's responses", c.done(5), c.start(6));
    c.before("a STORE over memory that a LOAD reads waits for the LOAD", c.done(7), c.start(8));
  }

  // a BOUNDARY holds every later step until the steps ahead of it have
  // completed, write responses included, while the weight prefetch runs on
  {
    Sched c{h, r, "fence"};
    std::vector<Instr> p = {store(g2, 0), ref::make_plain(ref::kOpBoundary), load(5, g3),
                            ref::make_gemm(window_gemm(g3, g4, 3)), end};
    r.check(run_case(h, p, {{0, slow}}) == Harness::Outcome::kEnd, "fence: job did not end");
    c.before("a LOAD behind the BOUNDARY waits for the STORE's responses", c.done(0), c.start(2));
    c.before("the LOAD behind the BOUNDARY starts in the cycles after it passes", c.start(2), c.done(0) + 4);
    c.before("the weights of a GEMM behind the BOUNDARY load ahead of it", c.weights(3), c.done(0));
  }

  // eight steps fill the window, so a ninth independent one waits for the
  // first to complete, and a seventh STORE behind the LOAD leaves it room
  for (unsigned stores : {7u, 6u}) {
    Sched c{h, r, stores == 7 ? "full window" : "window with room"};
    std::vector<Instr> p = {load(0, g2)};
    for (unsigned i = 0; i < stores; ++i) p.push_back(store(g2, 10 + i));
    p.push_back(load(1, g3));
    p.push_back(end);
    int last = static_cast<int>(stores) + 1;
    r.check(run_case(h, p, {{0, slow}}) == Harness::Outcome::kEnd, "%s: job did not end", c.name);
    if (stores == 7)
      c.before("the independent LOAD waits for room in the window", c.done(0), c.start(last));
    else
      c.before("the independent LOAD starts from the window's last entry", c.start(last), c.done(0));
  }

  // the weight prefetch runs ahead of GEMMs that wait on their input
  {
    Sched c{h, r, "prefetch"};
    std::vector<Instr> p = {load(0, g2), ref::make_gemm(window_gemm(g2, g3, 4)),
                            ref::make_gemm(window_gemm(g3, g4, 5)), end};
    r.check(run_case(h, p, {{0, slow}}) == Harness::Outcome::kEnd, "prefetch: job did not end");
    c.before("the first GEMM's weights load while it waits", c.weights(1), c.done(0));
    c.before("the second GEMM's weights load while both wait", c.weights(2), c.done(0));

    // an abort drops both prefetched halves, and the retry loads them again
    uint64_t taken = h.weights_taken;
    unsigned restarts = h.restarts;
    r.check(run_case(h, p, {{0, slow}}, 2) == Harness::Outcome::kEnd, "prefetch abort: job did not end");
    r.check(h.restarts == restarts + 1, "prefetch abort: the job was not restarted");
    r.check(h.weights_taken - taken == 4, "prefetch abort: %" PRIu64 " weight commands, expected 2 and 2 again",
            h.weights_taken - taken);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  auto dut = std::make_unique<Vsmn_cmdproc>(context.get());
  smn::Report report(context.get(), "cmdproc");
  Harness h(context.get(), dut.get(), &report);
  h.trace = smn::plusarg_u64(context.get(), "trace", 0) != 0;
  std::string mode = smn::plusarg_str(context.get(), "mode", "random");
  unsigned jobs = static_cast<unsigned>(smn::plusarg_u64(context.get(), "jobs", 12));

  h.reset(4);
  if (mode == "directed") {
    test_directed(h, report);
  } else if (mode == "random") {
    test_random(h, report, jobs, false);
  } else if (mode == "faults") {
    test_random(h, report, jobs, true);
  } else if (mode == "abort") {
    test_abort(h, report, jobs);
  } else if (mode == "start_abort") {
    test_start_abort(h, report, jobs);
  } else if (mode == "reset") {
    test_reset(h, report, jobs);
  } else if (mode == "end_abort") {
    test_end_abort(h, report, jobs);
  } else if (mode == "errors") {
    test_errors(h, report);
  } else if (mode == "perf") {
    test_perf(h, report);
  } else if (mode == "dispatch") {
    test_dispatch(h, report);
  } else if (mode == "window") {
    test_window(h, report);
  } else {
    report.fail("unknown mode %s", mode.c_str());
  }
  std::printf("cycles %" PRIu64 ", checks %" PRIu64 "\n", h.bench().cycle(), report.checks());
  dut->final();
  return report.finish();
}
