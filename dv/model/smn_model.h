#ifndef SMN_MODEL_H
#define SMN_MODEL_H

#include <cstdint>
#include <string>
#include <vector>

#include "smn_arith.h"
#include "smn_image.h"
#include "smn_memory.h"

namespace smn {

struct Fault {
  uint8_t code = 0;
  uint8_t unit = 0;
  uint64_t address = 0;
  uint8_t attempt = 0;
  uint32_t job_tag = 0;
};

// a fault caused from outside: an error response, a flipped scratchpad word,
// a withheld response
// instr values of a fault raised before the program starts
constexpr int kDescriptorFetch = -2;
constexpr int kMaskFetch = -1;

struct Injection {
  unsigned attempt = 0;
  int instr = 0;  // an instruction index, kDescriptorFetch or kMaskFetch
  uint8_t code = 0;
  uint8_t unit = 0;
  uint64_t address = 0;
};

struct JobScript {
  std::vector<Injection> injections;
  int engine_reset_attempt = -1;  // an engine reset arrives during this attempt
  int abort_attempt = -1;         // a software abort arrives during this attempt
  bool record_error = false;      // the completion record write gets an error response or times out
  bool record_withdrawn = false;  // an engine reset withdraws the record before its address is issued
  bool fetch_withdrawn = false;   // the descriptor read was never issued, so no tag arrives
};

struct JobResult {
  unsigned slot = 0;
  uint32_t tag = 0;
  uint8_t status = 0;
  uint8_t retries = 0;
  bool has_fault = false;
  Fault first;
  uint32_t saturations = 0;
  bool saturations_exact = true;
  bool record = false;
  uint64_t array_rows = 0;
};

// a tensor's scratchpad bytes, from its address to the end of its last row
struct SpadRange {
  uint64_t start = 0;
  uint64_t end = 0;
};

SpadRange spad_range(uint32_t address, unsigned rows, unsigned row_bytes, uint32_t pitch);

// A partial-sum read of one bank row with parity mismatches in the given
// columns is one PSUM_PARITY fault at the lowest of them. No column, no fault.
bool psum_read_fault(unsigned bank, unsigned row, const std::vector<unsigned>& columns, Fault& fault);
inline bool overlap(const SpadRange& a, const SpadRange& b) { return a.start < b.end && b.start < a.end; }

struct GemmTrace {
  unsigned job = 0;
  unsigned instr = 0;
  unsigned rows = 0;
  GemmFields fields;
  std::vector<int8_t> x;
  std::vector<int8_t> w;
  std::vector<int32_t> bias;
  std::vector<int8_t> residual;
  std::vector<int8_t> y;
  std::vector<uint8_t> gelu;
};

class Model {
 public:
  explicit Model(const Build& build);

  // rst_n: registers, ring and scratchpad
  void reset();
  // engine reset with no job active: the sweep clears the scratchpad
  void engine_reset();

  void set_ring(uint64_t base, unsigned size);
  // head_active: the job in slot head has started its fetch
  void set_tail(unsigned tail, bool head_active = false);
  void set_retry_limit(unsigned limit) { retry_limit_ = limit & 0xff; }

  bool pending() const { return (head_ != tail_ || empty_after_head_) && !halted_; }
  // runs the job in slot head
  JobResult run_job(const JobScript& script = JobScript());

  uint32_t ring_head() const { return head_; }
  bool halted() const { return halted_; }
  uint32_t last_status() const { return last_status_; }
  uint32_t last_tag() const { return last_tag_; }
  uint32_t jobs_done() const { return jobs_done_; }
  uint32_t sat_total() const { return sat_total_; }
  bool sat_total_exact() const { return sat_total_exact_; }
  uint32_t fault_count() const { return static_cast<uint32_t>(faults_.size()); }
  const std::vector<Fault>& faults() const { return faults_; }
  uint64_t array_rows() const { return array_rows_; }

  const uint8_t* spad() const { return spad_.data(); }
  uint8_t* spad() { return spad_.data(); }
  const uint8_t* param() const { return param_.data(); }

  Memory memory;
  // bytes whose final value the model cannot know, such as the STORE targets of a failed job
  Memory dont_care;

  // steps of units this build has, every one in this release
  struct StepsBuilt {
    bool qk = true;
    bool av = true;
    bool softmax = true;
    bool layernorm = true;
  };
  StepsBuilt built;
  void build_all_steps() { built = {true, true, true, true}; }
  bool keep_traces = false;
  std::vector<GemmTrace> traces;

 private:
  struct Outcome {
    bool ok = false;
    Fault fault;
  };

  struct JobContext {
    uint64_t slot_address = 0;
    Descriptor desc;
    uint32_t prog_hi = 0;
    std::vector<bool> valid;
    bool started = false;
    unsigned checkpoint = 0;
    uint32_t saturations = 0;
    uint64_t array_rows = 0;
    bool requant_seen = false;
    std::vector<std::pair<uint64_t, uint64_t>> store_ranges;
  };

  Outcome run_attempt(JobContext& job, unsigned attempt, const JobScript& script);
  bool check_descriptor(JobContext& job, Fault& fault);
  bool check_mask(JobContext& job, Fault& fault);
  bool check_instr(const JobContext& job, const Instr& instr, uint64_t address, Fault& fault) const;
  bool execute(JobContext& job, unsigned index, const Instr& instr, uint64_t address, Fault& fault);
  bool run_gemm(JobContext& job, unsigned index, const Instr& instr, Fault& fault);
  void run_qk(JobContext& job, const Instr& instr);
  void run_av(JobContext& job, const Instr& instr);
  void run_softmax(const JobContext& job, const Instr& instr);
  void run_layernorm(const JobContext& job, const Instr& instr);
  int check_row_step(const JobContext& job, const Instr& instr) const;

  // BAD_INSTR outside the activation region, NO_FIT past the rows of this build
  int region_code(const SpadRange& range) const;
  unsigned step_rows(const JobContext& job, const Instr& instr) const;

  void clear_scratchpad();
  void log_fault(const Fault& fault);

  Build build_;
  std::vector<uint8_t> spad_;
  std::vector<uint8_t> param_;
  uint64_t ring_base_ = 0;
  uint32_t ring_size_ = 0;
  uint32_t head_ = 0;
  uint32_t tail_ = 0;
  bool empty_after_head_ = false;
  uint32_t retry_limit_ = 2;
  bool halted_ = false;
  uint32_t last_status_ = 0;
  uint32_t last_tag_ = 0;
  uint32_t jobs_done_ = 0;
  uint32_t sat_total_ = 0;
  bool sat_total_exact_ = true;
  uint64_t array_rows_ = 0;
  unsigned job_count_ = 0;
  std::vector<Fault> faults_;
};

}  // namespace smn

#endif
