#ifndef CTRL_ENV_H
#define CTRL_ENV_H

#include <array>
#include <deque>
#include <map>
#include <memory>
#include <vector>

#include "Vsmn_ctrl_tb.h"
#include "smn_tb.h"

namespace ctrl {

// register offsets, statuses, event codes and units of the block
enum Reg : uint32_t {
  kId = 0x000,
  kBuild = 0x004,
  kCtrl = 0x008,
  kStatus = 0x00c,
  kRingBaseLo = 0x010,
  kRingBaseHi = 0x014,
  kRingSize = 0x018,
  kRingHead = 0x01c,
  kRingTail = 0x020,
  kRetryLimit = 0x024,
  kWatchdog = 0x028,
  kAxiTimeout = 0x02c,
  kIrqStatus = 0x030,
  kIrqEnable = 0x034,
  kCoalCount = 0x038,
  kCoalTimeout = 0x03c,
  kLastStatus = 0x040,
  kLastTag = 0x044,
  kJobsDone = 0x048,
  kSatTotal = 0x04c,
  kEccCorr = 0x050,
  kEccAddr = 0x054,
  kArrayBusy = 0x058,
  kGemmCycles = 0x05c,
  kJobCycles = 0x060,
  kFaultCount = 0x080,
  kFaultSel = 0x084,
  kFaultInfo = 0x088,
  kFaultAddrLo = 0x08c,
  kFaultAddrHi = 0x090,
  kFaultJob = 0x094,
  kFaultAck = 0x098,
  kFaultLost = 0x09c,
  kFaultDropped = 0x0a0,
};

enum Status : uint8_t {
  kOk = 1,
  kFailed = 2,
  kRejected = 3,
  kAborted = 4,
  kEngineFault = 5,
  kEngineReset = 6,
};

enum Code : uint8_t {
  kEccSingle = 0x01,
  kScrubDouble = 0x10,
  kEccDouble = 0x20,
  kPsumParity = 0x21,
  kCrcMismatch = 0x22,
  kRdSlverr = 0x24,
  kWrSlverr = 0x26,
  kWatchdogCode = 0x28,
  kBadDesc = 0x30,
  kBadInstr = 0x31,
  kMaskEmpty = 0x33,
  kAxiTimeoutCode = 0x40,
  kRecordErr = 0x41,
  kResetFault = 0x42,
};

enum Unit : uint8_t {
  kUnitCmdq = 1,
  kUnitCmdproc = 2,
  kUnitDma = 3,
  kUnitSpad = 4,
  kUnitAccum = 6,
  kUnitErrmgr = 10,
  kUnitScrubber = 11,
};

constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlEngineReset = 1u << 1;
constexpr uint32_t kCtrlAbort = 1u << 2;
constexpr uint32_t kStatSweepDone = 1u << 0;
constexpr uint32_t kStatBusy = 1u << 1;
constexpr uint32_t kStatHalted = 1u << 2;
constexpr uint32_t kStatResetting = 1u << 3;
constexpr uint32_t kIrqDone = 1u << 0;
constexpr uint32_t kIrqFault = 1u << 1;
constexpr unsigned kUnitSources = 6;  // event sources 1 to 6 of the block
constexpr unsigned kSweepCycles = 64;
constexpr unsigned kLogQueue = 4;     // cycles of events queued behind the one being logged
constexpr unsigned kMaxWait = 40;     // cycles an event may wait before it is taken
constexpr unsigned kRewriteDepth = 8;  // distinct rewrite words per attempt

inline unsigned code_class(uint8_t code) { return (code >> 4) & 7; }

struct Descriptor {
  uint32_t word[8] = {};
  std::array<uint8_t, 64> mask{};
};

// a descriptor that every rule accepts
Descriptor legal_descriptor(smn::Random& rng, uint32_t tag);

struct LogEntry {
  uint8_t unit;
  uint8_t cls;
  bool secondary;
  uint8_t code;
  uint8_t attempt;
  uint64_t addr;
  uint32_t job;
};

// one fault raised by a fake unit while an attempt runs
struct Fault {
  unsigned attempt;  // 1-based attempt that sees it
  unsigned after;    // cycles into the attempt's run
  unsigned source;   // event source, 1 to 6
  uint8_t code;
  uint8_t unit;
  uint64_t addr;
};

struct JobPlan {
  unsigned run_cycles = 40;
  std::vector<Fault> faults;
  bool abort_in_run = false;  // software abort while the first attempt runs
  unsigned abort_after = 5;
  uint32_t descriptor_errors = 0;  // error beats of the first attempt's fetches
  uint32_t mask_errors = 0;
};

struct Retirement {
  uint8_t status;
  uint32_t tag;
  uint8_t retries;
  uint8_t fault_unit;
  uint8_t fault_code;
  uint64_t cycle;
};

class Env {
 public:
  Env(VerilatedContext* context, Vsmn_ctrl_tb* dut, smn::Report* report);

  smn::Report& report() { return *report_; }
  smn::Random& rng() { return rng_; }
  Vsmn_ctrl_tb* dut() { return dut_; }
  uint64_t now() const { return bench_.cycle(); }
  bool running() const { return bench_.running(); }

  // clock and reset
  void cycle();
  void run(unsigned cycles);
  void reset(unsigned cycles);
  template <class Condition>
  bool until(Condition done, uint64_t max_cycles, const char* what) {
    for (uint64_t i = 0; i < max_cycles && running(); ++i) {
      if (done()) return true;
      cycle();
    }
    if (done()) return true;
    if (running()) report_->fail("%s: not within %" PRIu64 " cycles", what, max_cycles);
    return false;
  }

  // register port
  void write(uint32_t offset, uint32_t data, uint8_t strobe = 0xf);
  uint32_t read(uint32_t offset);
  void write_nowait(uint32_t offset, uint32_t data, uint8_t strobe = 0xf);
  void read_nowait(uint32_t offset);
  bool port_busy() const { return !writes_.empty() || !reads_.empty(); }
  std::deque<uint32_t>& read_results() { return read_results_; }
  void check_reg(uint32_t offset, uint32_t want, const char* what);

  // memory seen by the descriptor fetch and the record writer
  void mem_write32(uint64_t addr, uint32_t value);
  uint32_t mem_read32(uint64_t addr) const;
  void place_descriptor(uint64_t slot, const Descriptor& desc, uint64_t mask_addr);

  // ring helpers
  void setup_ring(uint64_t base, unsigned size);
  uint64_t slot_addr(unsigned index) const { return ring_base_ + 64ull * index; }
  unsigned ring_size() const { return ring_size_; }
  unsigned tail() const { return tail_; }
  void submit(const Descriptor& desc, const JobPlan& plan);
  void doorbell();
  bool wait_retirements(size_t count, uint64_t max_cycles);
  std::vector<Retirement>& retirements() { return retirements_; }
  void check_record(unsigned slot, uint8_t status, uint8_t retries, uint32_t tag,
                    uint8_t fault_code, uint8_t fault_unit, uint64_t fault_addr,
                    const char* what);
  bool record_written(unsigned slot) const;
  void clear_record(unsigned slot);

  // expected fault log, checked against FAULT_COUNT and the last 16 entries
  void expect_log(const LogEntry& entry) { expected_log_.push_back(entry); }
  std::vector<LogEntry>& expected_log() { return expected_log_; }
  void check_log(const char* what);

  // fake units, which hold their events until the error manager takes them;
  // the log entry of an event is worked out when it is taken, unless given
  void inject(unsigned source, uint8_t code, uint8_t unit, uint64_t addr);
  void inject_logged(unsigned source, uint8_t code, uint8_t unit, uint64_t addr,
                     const LogEntry& entry);
  bool events_held() const;
  void drop_events(unsigned count) { drop_now_ = count; }
  void set_rewrite_backpressure(unsigned percent) { rewrite_backpressure_ = percent; }
  void set_spad_busy(unsigned percent) { spad_busy_percent_ = percent; }
  void set_dma_busy(unsigned cycles) { dma_busy_ = cycles; }
  void set_backpressure(unsigned percent) { backpressure_ = percent; }
  void set_fetch_latency(unsigned cycles) { fetch_latency_ = cycles; }
  // holds ready low, as an orphan on the fetch or record ID does
  void hold_fetch(bool on) { fetch_held_ = on; }
  void hold_record(bool on) { record_held_ = on; }
  std::deque<uint32_t>& fetch_errors() { return fetch_errors_; }
  std::deque<bool>& record_errors() { return record_errors_; }
  void set_drain_cycles(unsigned cycles) { drain_cycles_ = cycles; }
  void set_counters(bool on) { counters_ = on; }

  // observed totals
  uint64_t sat_total() const { return sat_total_; }
  uint64_t ecc_total() const { return ecc_total_; }
  uint32_t ecc_last_addr() const { return ecc_last_addr_; }
  uint64_t busy_total() const { return busy_total_; }
  uint64_t gemm_total() const { return gemm_total_; }
  uint64_t job_cycles_total() const { return job_cycles_total_; }
  uint64_t restarts() const { return restarts_; }
  uint64_t engine_resets() const { return engine_resets_; }
  uint64_t reset_requests() const { return reset_requests_; }
  uint64_t last_reset_request() const { return last_reset_request_; }
  uint64_t job_starts() const { return job_starts_; }
  uint64_t fetch_requests() const { return fetch_requests_; }
  uint64_t fetch_withdrawals() const { return fetch_withdrawals_; }
  uint64_t record_withdrawals() const { return record_withdrawals_; }
  uint64_t last_mask_beat_at() const { return last_mask_beat_at_; }
  bool record_done_due() const { return rec_pending_ && rec_done_at_ <= now(); }
  std::vector<uint64_t>& fetch_addresses() { return fetch_addresses_; }
  uint64_t irq_done_rises() const { return irq_done_rises_; }
  uint64_t last_irq_done_rise() const { return last_irq_done_rise_; }
  uint32_t current_attempt() const { return attempt_; }
  uint64_t last_ar_accept() const { return last_ar_accept_; }
  uint64_t last_aw_accept() const { return last_aw_accept_; }
  bool draining() const { return cp_state_ == kCpAbort; }
  bool cp_running() const { return cp_state_ == kCpRun; }
  uint64_t last_sat_attempt() const { return last_sat_attempt_; }
  uint64_t events_taken() const { return events_taken_; }
  uint64_t longest_wait() const { return longest_wait_; }
  uint64_t cycles_refused() const { return cycles_refused_; }
  uint64_t busiest_take() const { return busiest_take_; }
  uint64_t faults_logged() const { return faults_logged_; }
  uint64_t rewrites() const { return rewrites_total_; }
  uint64_t drains_checked() const { return drains_checked_; }
  uint64_t dropped_total() const { return dropped_total_; }
  uint64_t held_while_idle() const { return held_while_idle_; }
  std::vector<std::vector<uint32_t>>& rewrite_lists() { return rewrite_lists_; }
  std::map<uint32_t, uint64_t>& record_cycles() { return record_cycles_; }
  std::map<uint32_t, uint64_t>& record_sat() { return record_sat_; }

 private:
  struct WriteOp {
    uint32_t offset;
    uint32_t data;
    uint8_t strobe;
    bool aw_done = false;
    bool w_done = false;
    unsigned aw_delay = 0;
    unsigned w_delay = 0;
  };
  struct ReadOp {
    uint32_t offset;
    bool ar_done = false;
    unsigned delay = 0;
  };
  struct FetchBeat {
    uint64_t ready_at;
    std::array<uint32_t, 8> data;
    bool last;
    bool err;
    bool descriptor;
    uint64_t request_addr;
  };
  struct Job {
    Descriptor desc;
    JobPlan plan;
  };
  struct HeldEvent {
    uint8_t code;
    uint8_t unit;
    uint64_t addr;
    bool given;
    LogEntry entry;
    uint64_t since;
  };
  enum CpState { kCpIdle, kCpRun, kCpAbort };
  enum ResetPhase { kResetNone, kResetWait, kResetSweep };

  void drive();
  void observe();
  void take_events();
  void check_log_model();
  void check_drain_end();
  void reset_models();
  uint32_t rand_ready() { return rng_.below(100) >= backpressure_; }

  VerilatedContext* context_;
  Vsmn_ctrl_tb* dut_;
  smn::Report* report_;
  smn::Bench<Vsmn_ctrl_tb> bench_;
  smn::Random rng_;

  // register port
  std::deque<WriteOp> writes_;
  std::deque<ReadOp> reads_;
  std::deque<uint32_t> read_results_;
  unsigned writes_done_ = 0;

  // memory and ring
  std::map<uint64_t, uint32_t> mem_;
  uint64_t ring_base_ = 0;
  unsigned ring_size_ = 0;
  unsigned tail_ = 0;
  std::map<uint64_t, Job> jobs_by_slot_;

  // descriptor fetch and record write
  std::deque<FetchBeat> fetch_beats_;
  std::deque<uint32_t> fetch_errors_;
  unsigned fetch_latency_ = 6;
  uint64_t rec_done_at_ = 0;
  bool rec_pending_ = false;
  bool rec_pending_err_ = false;
  std::deque<bool> record_errors_;
  unsigned backpressure_ = 30;
  bool fetch_held_ = false;
  bool record_held_ = false;
  bool fetch_waiting_ = false;
  bool record_waiting_ = false;
  bool abort_before_ = false;
  bool resetting_before_ = false;
  uint64_t fetch_withdrawals_ = 0;
  uint64_t record_withdrawals_ = 0;

  // fake command processor and datapath
  CpState cp_state_ = kCpIdle;
  unsigned cp_remaining_ = 0;
  unsigned cp_elapsed_ = 0;
  bool cp_started_ = false;
  bool cp_end_now_ = false;
  uint64_t cp_slot_ = 0;
  unsigned drain_cycles_ = 12;
  unsigned dma_busy_ = 0;
  unsigned sweep_remaining_ = kSweepCycles;
  uint32_t attempt_ = 0;
  bool attempt_faulted_ = false;
  bool faulted_before_ = false;
  bool prev_engine_rst_n_ = false;
  uint64_t engine_resets_ = 0;
  ResetPhase reset_phase_ = kResetNone;
  bool reset_before_ = false;
  uint64_t reset_requests_ = 0;
  uint64_t last_reset_request_ = ~0ull;
  uint32_t known_tag_ = 0;
  uint64_t last_ar_accept_ = ~0ull;
  uint64_t last_aw_accept_ = ~0ull;
  uint64_t attempt_sat_ = 0;
  uint64_t last_sat_attempt_ = 0;
  bool counters_ = true;
  bool prev_abort_ = false;
  bool prev_irq_done_ = false;
  uint64_t fetch_start_cycle_ = 0;
  bool prev_job_active_ = false;

  // events held by the fake units
  std::array<std::deque<HeldEvent>, kUnitSources + 1> held_;
  bool ended_ = false;
  unsigned drop_now_ = 0;

  // log queue of the error manager as the specification gives it
  unsigned model_cur_ = 0;
  std::deque<unsigned> model_queue_;
  bool expect_logged_ = false;
  bool expect_logged_next_ = false;
  uint64_t events_taken_ = 0;
  uint64_t longest_wait_ = 0;
  uint64_t cycles_refused_ = 0;
  uint64_t busiest_take_ = 0;
  uint64_t faults_logged_ = 0;

  // error rewrite
  std::vector<uint32_t> rewrite_expected_;
  bool rewrite_incomplete_ = false;
  std::vector<uint32_t> rewrite_seen_;
  std::vector<std::vector<uint32_t>> rewrite_lists_;
  unsigned rewrite_backpressure_ = 30;
  unsigned spad_busy_percent_ = 20;
  bool spad_idle_now_ = true;
  uint64_t rewrites_total_ = 0;
  uint64_t drains_checked_ = 0;
  uint64_t dropped_total_ = 0;
  uint64_t held_while_idle_ = 0;
  bool draining_seen_ = false;
  bool presented_before_ = false;
  uint64_t last_mask_beat_at_ = 0;

  // results
  std::vector<Retirement> retirements_;
  std::vector<LogEntry> expected_log_;
  std::map<uint32_t, uint64_t> record_cycles_;
  std::map<uint32_t, uint64_t> record_sat_;
  uint64_t sat_total_ = 0;
  uint64_t ecc_total_ = 0;
  uint32_t ecc_last_addr_ = 0;
  uint64_t busy_total_ = 0;
  uint64_t gemm_total_ = 0;
  uint64_t job_cycles_total_ = 0;
  uint64_t restarts_ = 0;
  uint64_t job_starts_ = 0;
  uint64_t fetch_requests_ = 0;
  std::vector<uint64_t> fetch_addresses_;
  uint64_t irq_done_rises_ = 0;
  uint64_t last_irq_done_rise_ = 0;
  uint8_t sat_now_ = 0;
  uint8_t ecc_now_ = 0;
  uint32_t ecc_addr_now_ = 0;
  bool busy_now_ = false;
  bool gemm_now_ = false;
};

}  // namespace ctrl

#endif
