#include "ctrl_env.h"

namespace ctrl {

namespace {

constexpr uint64_t kMaskRegion = 0x7f00000000ull;
constexpr uint64_t kCycleLimit = 4000000;

// heads from 1 to 16 that divide the hidden size
bool heads_divide(unsigned hidden, unsigned heads) {
  for (unsigned q = 0; q * heads <= hidden; ++q) {
    if (q * heads == hidden) return true;
  }
  return false;
}

}  // namespace

Descriptor legal_descriptor(smn::Random& rng, uint32_t tag) {
  Descriptor desc;
  unsigned seq = 8 + rng.below(505);
  unsigned hidden = 64 * (1 + rng.below(16));
  unsigned heads;
  do {
    heads = 1 + rng.below(16);
  } while (!heads_divide(hidden, heads));
  unsigned ffn = 32 * (1 + rng.below(128));
  uint64_t prog = (static_cast<uint64_t>(rng.next()) & 0xffffffffc0ull);
  desc.word[0] = tag;
  desc.word[1] = static_cast<uint32_t>(prog);
  desc.word[2] = static_cast<uint32_t>(prog >> 32) | ((1u + rng.below(0xffff)) << 16);
  desc.word[5] = seq | (heads << 16);
  desc.word[6] = hidden | (ffn << 16);
  desc.word[7] = 0;
  for (auto& byte : desc.mask) byte = static_cast<uint8_t>(rng.next());
  unsigned token = rng.below(seq);
  desc.mask[token / 8] |= static_cast<uint8_t>(1u << (token % 8));
  return desc;
}

Env::Env(VerilatedContext* context, Vsmn_ctrl_tb* dut, smn::Report* report)
    : context_(context),
      dut_(dut),
      report_(report),
      bench_(context, dut, report, kCycleLimit),
      rng_(report->seed()) {
  reset_models();
  drive();
  dut_->eval();
}

void Env::reset_models() {
  writes_.clear();
  reads_.clear();
  fetch_beats_.clear();
  rec_pending_ = false;
  fetch_waiting_ = false;
  record_waiting_ = false;
  cp_state_ = kCpIdle;
  cp_started_ = false;
  cp_remaining_ = 0;
  dma_busy_ = 0;
  sweep_remaining_ = kSweepCycles;
  attempt_ = 0;
  prev_abort_ = false;
  faulted_before_ = false;
  attempt_faulted_ = false;
  prev_engine_rst_n_ = false;
  engine_resets_ = 0;
  reset_phase_ = kResetNone;
  reset_before_ = false;
  prev_irq_done_ = false;
  prev_job_active_ = false;
  for (auto& queue : held_) queue.clear();
  ended_ = false;
  drop_now_ = 0;
  model_cur_ = 0;
  model_queue_.clear();
  expect_logged_ = false;
  expect_logged_next_ = false;
  rewrite_expected_.clear();
  rewrite_incomplete_ = false;
  rewrite_seen_.clear();
  draining_seen_ = false;
  expected_log_.clear();
  sat_total_ = 0;
  ecc_total_ = 0;
  ecc_last_addr_ = 0;
  busy_total_ = 0;
  gemm_total_ = 0;
  job_cycles_total_ = 0;
  ring_base_ = 0;
  ring_size_ = 0;
  tail_ = 0;
  jobs_by_slot_.clear();
}

void Env::reset(unsigned cycles) {
  dut_->rst_n = 0;
  for (unsigned i = 0; i < cycles; ++i) cycle();
  dut_->rst_n = 1;
}

void Env::run(unsigned cycles) {
  for (unsigned i = 0; i < cycles && running(); ++i) cycle();
}

void Env::cycle() {
  drive();
  dut_->eval();
  observe();
  bench_.tick();
  drop_now_ = 0;
}

// inputs for the coming edge
void Env::drive() {
  Vsmn_ctrl_tb* d = dut_;

  // register port
  if (!writes_.empty()) {
    const WriteOp& op = writes_.front();
    d->s_axil_awvalid = !op.aw_done && op.aw_delay == 0;
    d->s_axil_awaddr = op.offset;
    d->s_axil_wvalid = !op.w_done && op.w_delay == 0;
    d->s_axil_wdata = op.data;
    d->s_axil_wstrb = op.strobe;
  } else {
    d->s_axil_awvalid = 0;
    d->s_axil_wvalid = 0;
  }
  if (!reads_.empty()) {
    const ReadOp& op = reads_.front();
    d->s_axil_arvalid = !op.ar_done && op.delay == 0;
    d->s_axil_araddr = op.offset;
  } else {
    d->s_axil_arvalid = 0;
  }
  d->s_axil_bready = rand_ready();
  d->s_axil_rready = rand_ready();

  // descriptor fetch
  d->fetch_req_ready = rand_ready() && !fetch_held_;
  if (!fetch_beats_.empty() && fetch_beats_.front().ready_at <= now()) {
    const FetchBeat& beat = fetch_beats_.front();
    d->fetch_rsp_valid = 1;
    for (int i = 0; i < 8; ++i) d->fetch_rsp_data[i] = beat.data[i];
    d->fetch_rsp_last = beat.last;
    d->fetch_rsp_err = beat.err;
    if (beat.last && !beat.descriptor) last_mask_beat_at_ = now();
    // the DMA reports the read error itself
    if (beat.err) {
      inject(2, kRdSlverr, kUnitDma, beat.request_addr);
    } else if (beat.descriptor) {
      known_tag_ = beat.data[0];
    }
  } else {
    d->fetch_rsp_valid = 0;
    d->fetch_rsp_last = 0;
    d->fetch_rsp_err = 0;
  }

  // record write
  d->rec_ready = rand_ready() && !record_held_;
  d->rec_done = rec_pending_ && rec_done_at_ <= now();
  d->rec_err = d->rec_done && rec_pending_err_;

  // fake command processor
  cp_end_now_ = false;
  sat_now_ = 0;
  busy_now_ = false;
  gemm_now_ = false;
  if (cp_state_ == kCpRun) {
    auto found = jobs_by_slot_.find(cp_slot_);
    if (found != jobs_by_slot_.end()) {
      const JobPlan& plan = found->second.plan;
      for (unsigned source = 1; source <= kUnitSources; ++source) {
        for (const Fault& fault : plan.faults) {
          if (fault.attempt != attempt_ || fault.after != cp_elapsed_ || fault.source != source) {
            continue;
          }
          inject(fault.source, fault.code, fault.unit, fault.addr);
        }
      }
      if (plan.abort_in_run && attempt_ == 1 && plan.abort_after == cp_elapsed_) {
        write_nowait(kCtrl, kCtrlEnable | kCtrlAbort);
      }
    }
    if (cp_remaining_ == 0) cp_end_now_ = true;
    if (counters_) {
      sat_now_ = static_cast<uint8_t>(rng_.chance(20) ? rng_.below(200) : 0);
      busy_now_ = rng_.chance(70);
      gemm_now_ = rng_.chance(80);
    }
  }
  d->job_end = cp_end_now_;
  d->sat_inc = sat_now_;
  d->array_busy = busy_now_;
  d->gemm_active = gemm_now_;
  bool cp_idle = cp_state_ != kCpAbort && !(cp_state_ == kCpRun && !cp_end_now_);
  d->cmdproc_idle = cp_idle;
  d->array_idle = cp_idle;
  d->accum_idle = cp_idle && dma_busy_ < 3;
  d->requant_idle = cp_idle;
  d->dma_idle = fetch_beats_.empty() && !rec_pending_ && dma_busy_ == 0;
  d->sweep_done = sweep_remaining_ == 0;
  spad_idle_now_ = !rng_.chance(spad_busy_percent_);
  d->spad_idle = spad_idle_now_;
  d->erw_req_ready = rng_.below(100) >= rewrite_backpressure_;
  d->ev_dropped = drop_now_;

  // counters from the scratchpad
  ecc_now_ = 0;
  if (counters_ && rng_.chance(3)) {
    ecc_now_ = static_cast<uint8_t>(1 + rng_.below(15));
    ecc_addr_now_ = static_cast<uint32_t>(rng_.next() & 0x1fffff);
  }
  d->ecc_corr_inc = ecc_now_;
  d->ecc_corr_addr = ecc_addr_now_;

  // events of the fake units, the oldest of each held until taken
  uint64_t codes = 0;
  uint32_t units = 0;
  d->unit_ev_valid = 0;
  for (int i = 0; i < 8; ++i) d->unit_ev_addr[i] = 0;
  for (unsigned s = 1; s <= kUnitSources; ++s) {
    unsigned lane = s - 1;
    if (held_[s].empty()) continue;
    const HeldEvent& event = held_[s].front();
    d->unit_ev_valid |= 1u << lane;
    codes |= static_cast<uint64_t>(event.code) << (8 * lane);
    units |= static_cast<uint32_t>(event.unit) << (4 * lane);
    for (unsigned bit = 0; bit < 40; ++bit) {
      if ((event.addr >> bit) & 1) {
        unsigned pos = 40 * lane + bit;
        d->unit_ev_addr[pos / 32] |= 1u << (pos % 32);
      }
    }
  }
  d->unit_ev_code = codes;
  d->unit_ev_unit = units;
}

// handshakes and pulses of the coming edge
void Env::observe() {
  Vsmn_ctrl_tb* d = dut_;
  if (!d->rst_n) {
    report_->check(!d->s_axil_awready && !d->s_axil_wready && !d->s_axil_arready,
                   "register port ready during reset");
    reset_models();
    return;
  }

  take_events();
  check_log_model();
  check_drain_end();

  // register port
  if (d->s_axil_bvalid && d->s_axil_bready) {
    if (writes_.empty() || !writes_.front().aw_done || !writes_.front().w_done) {
      report_->fail("write response without a write");
    } else {
      writes_.pop_front();
      ++writes_done_;
    }
    report_->check_eq(d->s_axil_bresp, 0, "bresp");
  }
  if (!writes_.empty()) {
    WriteOp& op = writes_.front();
    if (d->s_axil_awvalid && d->s_axil_awready) {
      op.aw_done = true;
      last_aw_accept_ = now();
    }
    if (d->s_axil_wvalid && d->s_axil_wready) op.w_done = true;
    if (op.aw_delay) --op.aw_delay;
    if (op.w_delay) --op.w_delay;
  }
  if (d->s_axil_rvalid && d->s_axil_rready) {
    if (reads_.empty() || !reads_.front().ar_done) {
      report_->fail("read data without a read");
    } else {
      reads_.pop_front();
      read_results_.push_back(d->s_axil_rdata);
    }
    report_->check_eq(d->s_axil_rresp, 0, "rresp");
  }
  if (!reads_.empty()) {
    ReadOp& op = reads_.front();
    if (d->s_axil_arvalid && d->s_axil_arready) {
      op.ar_done = true;
      last_ar_accept_ = now();
    }
    if (op.delay) --op.delay;
  }

  // the write gate closes in the cycle after a fault and opens again with the
  // restart or the retirement
  if (d->job_active && !d->job_restart && !d->retire_valid) {
    if (faulted_before_) {
      report_->check(!d->write_gate_open, "write gate open after a fault at cycle %" PRIu64,
                     now());
    } else if (cp_state_ == kCpRun && !d->engine_abort) {
      report_->check(d->write_gate_open, "write gate closed without a fault at cycle %" PRIu64,
                     now());
    }
  }

  // a job starts with its descriptor fetch, never from the cycle of an
  // engine reset request until the end of its sweep
  if (d->job_active && !prev_job_active_) {
    report_->check(!reset_before_, "job made active at cycle %" PRIu64 " during an engine reset",
                   now());
    attempt_ = 1;
    attempt_faulted_ = false;
    ended_ = false;
    rewrite_expected_.clear();
    rewrite_incomplete_ = false;
    rewrite_seen_.clear();
    known_tag_ = 0;
    attempt_sat_ = 0;
    fetch_start_cycle_ = now();
    cp_started_ = false;
    cp_slot_ = d->ring_head;
  }

  // descriptor fetch
  if (d->fetch_rsp_valid) fetch_beats_.pop_front();
  if (d->fetch_req_valid && d->fetch_req_ready) {
    ++fetch_requests_;
    fetch_addresses_.push_back(d->fetch_req_addr);
    if (!d->job_active) report_->fail("fetch request outside a job");
    uint64_t addr = d->fetch_req_addr;
    unsigned beats = d->fetch_req_beats;
    uint32_t error_mask = 0;
    if (!fetch_errors_.empty()) {
      error_mask = fetch_errors_.front();
      fetch_errors_.pop_front();
    } else if (attempt_ == 1) {
      auto found = jobs_by_slot_.find(cp_slot_);
      if (found != jobs_by_slot_.end()) {
        error_mask = beats == 1 ? found->second.plan.descriptor_errors
                                : found->second.plan.mask_errors;
      }
    }
    uint64_t at = now() + fetch_latency_ + rng_.below(4);
    if (!fetch_beats_.empty()) at = std::max(at, fetch_beats_.back().ready_at + 1);
    for (unsigned b = 0; b < beats; ++b) {
      FetchBeat beat;
      beat.ready_at = at;
      for (unsigned i = 0; i < 8; ++i) beat.data[i] = mem_read32(addr + 32 * b + 4 * i);
      beat.last = b + 1 == beats;
      beat.err = (error_mask >> b) & 1;
      beat.descriptor = beats == 1;
      beat.request_addr = addr;
      fetch_beats_.push_back(beat);
      at += 1 + (rng_.chance(backpressure_) ? rng_.below(3) : 0);
    }
  }

  // a request that drops unaccepted is withdrawn, the fetch by an abort and
  // the record by an engine reset
  if (fetch_waiting_ && !d->fetch_req_valid) {
    ++fetch_withdrawals_;
    report_->check(abort_before_, "fetch request withdrawn without an abort at cycle %" PRIu64,
                   now());
  }
  if (record_waiting_ && !d->rec_valid) {
    ++record_withdrawals_;
    report_->check(resetting_before_,
                   "record request withdrawn without an engine reset at cycle %" PRIu64, now());
  }
  fetch_waiting_ = d->fetch_req_valid && !d->fetch_req_ready;
  record_waiting_ = d->rec_valid && !d->rec_ready;
  abort_before_ = d->engine_abort;
  resetting_before_ = d->engine_resetting;

  // record write
  if (d->rec_done) rec_pending_ = false;
  if (d->rec_valid && d->rec_ready) {
    if (rec_pending_) report_->fail("second record before the first completed");
    uint64_t addr = d->rec_addr;
    for (unsigned i = 0; i < 8; ++i) mem_write32(addr + 4 * i, d->rec_data[i]);
    rec_pending_ = true;
    rec_done_at_ = now() + 2 + rng_.below(10);
    rec_pending_err_ = false;
    if (!record_errors_.empty()) {
      rec_pending_err_ = record_errors_.front();
      record_errors_.pop_front();
    }
  }

  // job lifecycle, saturations of this cycle count unless the attempt restarts
  attempt_sat_ += sat_now_;
  if (d->job_active) ++job_cycles_total_;
  if (d->job_end) ended_ = true;
  if (d->retire_valid) {
    attempt_faulted_ = false;
    record_cycles_[cp_slot_] = now() - fetch_start_cycle_;
    record_sat_[cp_slot_] = attempt_sat_;
    last_sat_attempt_ = attempt_sat_;
  }
  if (d->retire_done) {
    retirements_.push_back({d->retire_done_status, d->retire_done_tag, d->retire_done_retries,
                            d->retire_done_fault_unit, d->retire_done_fault_code, now()});
  }
  if (d->job_start) {
    ++job_starts_;
    auto found = jobs_by_slot_.find(d->ring_head);
    if (found == jobs_by_slot_.end()) {
      report_->fail("job start for slot %u, which was never submitted", d->ring_head);
    } else {
      const Descriptor& desc = found->second.desc;
      uint64_t prog = desc.word[1] | (static_cast<uint64_t>(desc.word[2] & 0xff) << 32);
      report_->check_eq(d->job_tag, desc.word[0], "job_tag");
      report_->check_eq(d->job_prog_addr, prog, "job_prog_addr");
      report_->check_eq(d->job_prog_len, desc.word[2] >> 16, "job_prog_len");
      report_->check_eq(d->job_seq_len, desc.word[5] & 0x3ff, "job_seq_len");
      report_->check_eq(d->job_heads, (desc.word[5] >> 16) & 0x1f, "job_heads");
      report_->check_eq(d->job_hidden, desc.word[6] & 0x7ff, "job_hidden");
      report_->check_eq(d->job_ffn, (desc.word[6] >> 16) & 0x1fff, "job_ffn");
      for (unsigned i = 0; i < 16; ++i) {
        uint32_t want = 0;
        for (unsigned b = 0; b < 4; ++b) want |= static_cast<uint32_t>(desc.mask[4 * i + b]) << (8 * b);
        report_->check_eq(d->job_mask[i], want, "job_mask word");
      }
      cp_state_ = kCpRun;
      cp_started_ = true;
      attempt_faulted_ = false;
      cp_elapsed_ = 0;
      cp_remaining_ = found->second.plan.run_cycles;
      attempt_sat_ = 0;
    }
  } else if (d->job_restart) {
    ++restarts_;
    ++attempt_;
    attempt_sat_ = 0;
    attempt_faulted_ = false;
    ended_ = false;
    if (cp_started_) {
      cp_state_ = kCpRun;
      cp_elapsed_ = 0;
      auto found = jobs_by_slot_.find(cp_slot_);
      cp_remaining_ = found == jobs_by_slot_.end() ? 20 : found->second.plan.run_cycles;
    }
  } else if (d->engine_abort && cp_state_ == kCpRun) {
    cp_state_ = kCpAbort;
    cp_remaining_ = rng_.below(drain_cycles_ + 1);
    dma_busy_ = rng_.below(drain_cycles_ + 1);
  } else if (cp_state_ == kCpRun) {
    if (cp_end_now_) {
      cp_state_ = kCpIdle;
    } else {
      ++cp_elapsed_;
      if (cp_remaining_) --cp_remaining_;
    }
  } else if (cp_state_ == kCpAbort) {
    if (cp_remaining_ == 0) {
      cp_state_ = kCpIdle;
    } else {
      --cp_remaining_;
    }
  }
  if (d->engine_abort && !prev_abort_ && cp_state_ == kCpIdle) {
    dma_busy_ = rng_.below(drain_cycles_ + 1);
  }
  if (dma_busy_ && !d->engine_abort) --dma_busy_;
  if (dma_busy_ && d->engine_abort && rng_.chance(50)) --dma_busy_;

  sat_total_ += sat_now_;
  ecc_total_ += ecc_now_;
  if (ecc_now_) ecc_last_addr_ = ecc_addr_now_;
  busy_total_ += busy_now_;
  gemm_total_ += gemm_now_;

  // interrupts
  if (d->irq_done && !prev_irq_done_) {
    ++irq_done_rises_;
    last_irq_done_rise_ = now();
  }
  prev_irq_done_ = d->irq_done;

  // scratchpad sweep after every engine reset, which waits for held events
  if (!d->engine_rst_n && prev_engine_rst_n_) {
    ++engine_resets_;
    report_->check(!events_held(), "engine reset at cycle %" PRIu64 " with an event held", now());
  }
  prev_engine_rst_n_ = d->engine_rst_n;
  if (!d->engine_rst_n) {
    sweep_remaining_ = kSweepCycles;
    cp_state_ = kCpIdle;
  } else if (sweep_remaining_) {
    --sweep_remaining_;
  }

  // engine reset phases, a request while one runs is ignored
  if (d->sw_engine_reset) {
    ++reset_requests_;
    last_reset_request_ = now();
  }
  if (reset_phase_ == kResetNone && d->sw_engine_reset) {
    reset_phase_ = kResetWait;
  } else if (reset_phase_ == kResetWait && !d->engine_rst_n) {
    reset_phase_ = kResetSweep;
  } else if (reset_phase_ == kResetSweep && d->sweep_done) {
    reset_phase_ = kResetNone;
  }
  reset_before_ = reset_phase_ != kResetNone;

  faulted_before_ = attempt_faulted_;
  prev_abort_ = d->engine_abort;
  prev_job_active_ = d->job_active;
}

void Env::write_nowait(uint32_t offset, uint32_t data, uint8_t strobe) {
  WriteOp op;
  op.offset = offset;
  op.data = data;
  op.strobe = strobe;
  if (backpressure_) {
    op.aw_delay = rng_.chance(30) ? rng_.below(3) : 0;
    op.w_delay = rng_.chance(30) ? rng_.below(3) : 0;
  }
  writes_.push_back(op);
}

void Env::read_nowait(uint32_t offset) {
  ReadOp op;
  op.offset = offset;
  if (backpressure_) op.delay = rng_.chance(30) ? rng_.below(3) : 0;
  reads_.push_back(op);
}

void Env::write(uint32_t offset, uint32_t data, uint8_t strobe) {
  write_nowait(offset, data, strobe);
  until([&] { return writes_.empty(); }, 1000, "register write");
}

uint32_t Env::read(uint32_t offset) {
  read_nowait(offset);
  if (!until([&] { return reads_.empty(); }, 1000, "register read")) return 0xdeadbeef;
  if (read_results_.empty()) return 0xdeadbeef;
  uint32_t value = read_results_.back();
  read_results_.pop_back();
  return value;
}

void Env::check_reg(uint32_t offset, uint32_t want, const char* what) {
  uint32_t got = read(offset);
  report_->check(got == want, "%s (0x%03x): got 0x%08x, expected 0x%08x", what, offset, got,
                 want);
}

void Env::mem_write32(uint64_t addr, uint32_t value) { mem_[addr & ~3ull] = value; }

uint32_t Env::mem_read32(uint64_t addr) const {
  auto found = mem_.find(addr & ~3ull);
  return found == mem_.end() ? 0 : found->second;
}

void Env::place_descriptor(uint64_t slot, const Descriptor& desc, uint64_t mask_addr) {
  for (unsigned i = 0; i < 8; ++i) mem_write32(slot + 4 * i, desc.word[i]);
  for (unsigned i = 0; i < 16; ++i) {
    uint32_t word = 0;
    for (unsigned b = 0; b < 4; ++b) word |= static_cast<uint32_t>(desc.mask[4 * i + b]) << (8 * b);
    mem_write32(mask_addr + 4 * i, word);
  }
}

void Env::setup_ring(uint64_t base, unsigned size) {
  write(kCtrl, 0);
  write(kRingBaseLo, static_cast<uint32_t>(base));
  write(kRingBaseHi, static_cast<uint32_t>(base >> 32));
  write(kRingSize, size);
  ring_base_ = base & 0xffffffffc0ull;
  ring_size_ = size;
  tail_ = 0;
  jobs_by_slot_.clear();
}

void Env::submit(const Descriptor& source, const JobPlan& plan) {
  Descriptor desc = source;
  uint64_t mask_addr = kMaskRegion + 64ull * tail_;
  if (desc.word[3] == 0 && desc.word[4] == 0) {
    desc.word[3] = static_cast<uint32_t>(mask_addr);
    desc.word[4] = static_cast<uint32_t>(mask_addr >> 32);
  } else {
    mask_addr = desc.word[3] | (static_cast<uint64_t>(desc.word[4] & 0xff) << 32);
  }
  place_descriptor(slot_addr(tail_), desc, mask_addr & ~63ull);
  clear_record(tail_);
  jobs_by_slot_[tail_] = {desc, plan};
  tail_ = (tail_ + 1) % ring_size_;
}

void Env::doorbell() { write(kRingTail, tail_); }

bool Env::wait_retirements(size_t count, uint64_t max_cycles) {
  return until([&] { return retirements_.size() >= count; }, max_cycles, "job retirement");
}

void Env::clear_record(unsigned slot) {
  for (unsigned i = 0; i < 8; ++i) mem_write32(slot_addr(slot) + 32 + 4 * i, 0);
}

bool Env::record_written(unsigned slot) const { return mem_read32(slot_addr(slot) + 32) != 0; }

void Env::check_record(unsigned slot, uint8_t status, uint8_t retries, uint32_t tag,
                       uint8_t fault_code, uint8_t fault_unit, uint64_t fault_addr,
                       const char* what) {
  uint64_t base = slot_addr(slot) + 32;
  uint32_t word0 = status | (retries << 8) | (fault_code << 16) | ((fault_unit & 0xfu) << 24) |
                   (code_class(fault_code) << 28) | 0x80000000u;
  char label[160];
  std::snprintf(label, sizeof label, "%s record word 0", what);
  report_->check_eq(mem_read32(base), word0, label);
  std::snprintf(label, sizeof label, "%s record tag", what);
  report_->check_eq(mem_read32(base + 4), tag, label);
  std::snprintf(label, sizeof label, "%s record saturations", what);
  report_->check_eq(mem_read32(base + 8), record_sat_[slot] & 0xffffffffu, label);
  std::snprintf(label, sizeof label, "%s record cycles", what);
  report_->check_eq(mem_read32(base + 12), record_cycles_[slot] & 0xffffffffu, label);
  std::snprintf(label, sizeof label, "%s record fault address", what);
  report_->check_eq(mem_read32(base + 16) | (static_cast<uint64_t>(mem_read32(base + 20)) << 32),
                    fault_addr, label);
  std::snprintf(label, sizeof label, "%s record zero words", what);
  report_->check_eq(mem_read32(base + 24) | mem_read32(base + 28), 0, label);
}

void Env::check_log(const char* what) {
  uint32_t count = read(kFaultCount);
  report_->check(count == expected_log_.size(), "%s: fault count %u, expected %zu", what, count,
                 expected_log_.size());
  if (count != expected_log_.size()) return;
  unsigned shown = count < 16 ? count : 16;
  for (unsigned k = count - shown; k < count; ++k) {
    const LogEntry& want = expected_log_[k];
    write(kFaultSel, k % 16);
    uint32_t info = read(kFaultInfo);
    uint32_t want_info = (want.unit & 0xfu) | ((want.cls & 7u) << 4) | (want.secondary << 7) |
                         (want.code << 8) | (want.attempt << 16) | 0x80000000u;
    report_->check(info == want_info, "%s: log entry %u info 0x%08x, expected 0x%08x", what, k,
                   info, want_info);
    uint32_t lo = read(kFaultAddrLo);
    uint32_t hi = read(kFaultAddrHi);
    report_->check(lo == static_cast<uint32_t>(want.addr) && hi == ((want.addr >> 32) & 0xff),
                   "%s: log entry %u address 0x%02x%08x, expected 0x%010" PRIx64, what, k, hi, lo,
                   want.addr);
    uint32_t job = read(kFaultJob);
    report_->check(job == want.job, "%s: log entry %u job 0x%08x, expected 0x%08x", what, k, job,
                   want.job);
  }
}

void Env::inject(unsigned source, uint8_t code, uint8_t unit, uint64_t addr) {
  if (source < 1 || source > kUnitSources) {
    report_->fail("event source %u does not exist", source);
    return;
  }
  uint64_t since = held_[source].empty() ? now() : ~0ull;
  held_[source].push_back({code, unit, addr & 0xffffffffffull, false, LogEntry(), since});
}

void Env::inject_logged(unsigned source, uint8_t code, uint8_t unit, uint64_t addr,
                        const LogEntry& entry) {
  if (source < 1 || source > kUnitSources) {
    report_->fail("event source %u does not exist", source);
    return;
  }
  uint64_t since = held_[source].empty() ? now() : ~0ull;
  held_[source].push_back({code, unit, addr & 0xffffffffffull, true, entry, since});
}

bool Env::events_held() const {
  for (const auto& queue : held_) {
    if (!queue.empty()) return true;
  }
  return false;
}

// events taken at the coming edge, logged in source order; a fault is
// secondary once a job-fatal fault of its attempt has been taken, after END,
// while no job is active and from an engine reset request until the units
// are reset
void Env::take_events() {
  Vsmn_ctrl_tb* d = dut_;
  bool reset_waiting =
      reset_phase_ == kResetWait || (reset_phase_ == kResetNone && d->sw_engine_reset);
  unsigned ready = d->unit_ev_ready;
  bool common = (ready == 0) || (ready == 0x3f);
  report_->check(common, "ev_ready differs between sources (0x%02x) at cycle %" PRIu64, ready,
                 now());
  report_->check((d->cmdq_ev_ready != 0) == ((ready & 1) != 0),
                 "the command queue's ev_ready differs at cycle %" PRIu64, now());
  bool job = d->job_active || d->retire_done;
  bool secondary =
      attempt_faulted_ || d->engine_abort || !d->job_active || ended_ || reset_waiting;
  bool faulted = false;
  unsigned loggable = 0;
  if (d->cmdq_ev_valid && d->cmdq_ev_ready) ++loggable;
  if (d->watchdog_taken) {
    ++loggable;
    faulted = true;
  }
  if (!(ready & 1)) {
    bool waiting = d->cmdq_ev_valid != 0;
    for (unsigned s = 1; s <= kUnitSources; ++s) waiting = waiting || !held_[s].empty();
    if (waiting) ++cycles_refused_;
  }
  unsigned taken_now = 0;
  for (unsigned s = 1; s <= kUnitSources; ++s) {
    if (held_[s].empty() || !((ready >> (s - 1)) & 1)) continue;
    HeldEvent event = held_[s].front();
    held_[s].pop_front();
    if (!held_[s].empty()) held_[s].front().since = now() + 1;
    ++events_taken_;
    ++taken_now;
    uint64_t wait = now() - event.since;
    longest_wait_ = std::max(longest_wait_, wait);
    report_->check(wait <= kMaxWait, "event on source %u waited %" PRIu64 " cycles", s, wait);
    unsigned cls = code_class(event.code);
    if (cls == 0) continue;
    ++loggable;
    if (event.given) {
      expected_log_.push_back(event.entry);
    } else {
      expected_log_.push_back({event.unit, static_cast<uint8_t>(cls), secondary, event.code,
                               static_cast<uint8_t>(job ? attempt_ : 0), event.addr,
                               job ? known_tag_ : 0});
    }
    if (cls >= 2) faulted = true;
    // scratchpad words of double-bit errors are rewritten before the retry
    if (event.code == kEccDouble && d->job_active && !ended_) {
      uint32_t word = static_cast<uint32_t>((event.addr >> 3) & 0x3ffff);
      bool known = false;
      for (uint32_t seen : rewrite_expected_) known = known || seen == word;
      if (!known) {
        if (rewrite_expected_.size() < kRewriteDepth) {
          rewrite_expected_.push_back(word);
        } else {
          rewrite_incomplete_ = true;
        }
      }
    }
  }
  busiest_take_ = std::max<uint64_t>(busiest_take_, taken_now);
  if (drop_now_) {
    dropped_total_ += drop_now_;
    if (d->job_active && !ended_) {
      rewrite_incomplete_ = true;
      faulted = true;
    }
  }
  if (faulted && d->job_active && !ended_) attempt_faulted_ = true;

  // the log queue, one fault per cycle behind the cycle being logged
  report_->check((ready != 0) == (model_queue_.size() < kLogQueue),
                 "ev_ready %s with %zu cycles of events queued at cycle %" PRIu64,
                 ready ? "high" : "low", model_queue_.size(), now());
  bool logs = false;
  if (model_cur_ == 0) {
    if (loggable) {
      logs = true;
      model_cur_ = loggable - 1;
    }
  } else {
    logs = true;
    unsigned remaining = model_cur_ - 1;
    if (remaining) {
      model_cur_ = remaining;
      if (loggable) model_queue_.push_back(loggable);
    } else if (!model_queue_.empty()) {
      model_cur_ = model_queue_.front();
      model_queue_.pop_front();
      if (loggable) model_queue_.push_back(loggable);
    } else {
      model_cur_ = loggable;
    }
  }
  expect_logged_next_ = logs;
}

void Env::check_log_model() {
  Vsmn_ctrl_tb* d = dut_;
  report_->check((d->fault_logged != 0) == expect_logged_,
                 "fault %slogged at cycle %" PRIu64 ", the log queue says otherwise",
                 d->fault_logged ? "" : "not ", now());
  if (d->fault_logged) ++faults_logged_;
  expect_logged_ = expect_logged_next_;
}

// a drain ends only when every unit is idle, no event is held, every fault is
// logged and the rewrite list has been written
void Env::check_drain_end() {
  Vsmn_ctrl_tb* d = dut_;
  if (d->erw_req_valid) {
    report_->check(d->engine_abort, "rewrite request outside a drain at cycle %" PRIu64, now());
    report_->check((d->erw_req_addr & 7) == 0, "rewrite address 0x%x not a word",
                   d->erw_req_addr);
    if (d->erw_req_ready) {
      rewrite_seen_.push_back(d->erw_req_addr >> 3);
      ++rewrites_total_;
    }
  }
  if (d->engine_abort) {
    draining_seen_ = true;
    bool units_idle = d->cmdproc_idle && d->dma_idle && d->accum_idle && spad_idle_now_;
    if (units_idle && events_held()) ++held_while_idle_;
  }
  bool ended = draining_seen_ && !d->engine_abort && d->job_active;
  if (ended) {
    report_->check(!presented_before_, "drain ended at cycle %" PRIu64 " with an event held",
                   now());
    report_->check(!d->fault_logged && model_cur_ == 0 && model_queue_.empty(),
                   "drain ended at cycle %" PRIu64 " with faults not yet logged", now());
    report_->check(rewrite_seen_ == rewrite_expected_,
                   "drain ended at cycle %" PRIu64 " after %zu rewrites, expected %zu", now(),
                   rewrite_seen_.size(), rewrite_expected_.size());
    bool retried = d->job_restart != 0;
    if (rewrite_incomplete_) {
      report_->check(!retried, "retry at cycle %" PRIu64 " after an incomplete rewrite", now());
    }
    rewrite_lists_.push_back(rewrite_seen_);
    ++drains_checked_;
    rewrite_expected_.clear();
    rewrite_seen_.clear();
    rewrite_incomplete_ = false;
    draining_seen_ = false;
  } else if (!d->engine_abort) {
    draining_seen_ = false;
  }
  presented_before_ = d->cmdq_ev_valid || d->unit_ev_valid;
}

}  // namespace ctrl
