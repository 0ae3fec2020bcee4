#ifndef SMN_ENV_H
#define SMN_ENV_H

#include <algorithm>
#include <cinttypes>
#include <functional>
#include <string>
#include <vector>

#include "Vsmn_npu_top.h"
#include "smn_axi_mem.h"
#include "smn_jobs.h"
#include "smn_model.h"
#include "smn_sram.h"
#include "smn_tb.h"
#include "smn_trace.h"

#ifndef SMN_NUM_PE
#define SMN_NUM_PE 32
#endif
#ifndef SMN_PE_MULTS
#define SMN_PE_MULTS 32
#endif
#ifndef SMN_SPAD_DEPTH
#define SMN_SPAD_DEPTH 2048
#endif

namespace smn {

// register offsets
enum Reg : uint32_t {
  kRegId = 0x000,
  kRegBuild = 0x004,
  kRegCtrl = 0x008,
  kRegStatus = 0x00c,
  kRegRingBaseLo = 0x010,
  kRegRingBaseHi = 0x014,
  kRegRingSize = 0x018,
  kRegRingHead = 0x01c,
  kRegRingTail = 0x020,
  kRegRetryLimit = 0x024,
  kRegWatchdog = 0x028,
  kRegAxiTimeout = 0x02c,
  kRegIrqStatus = 0x030,
  kRegIrqEnable = 0x034,
  kRegCoalCount = 0x038,
  kRegCoalTimeout = 0x03c,
  kRegLastStatus = 0x040,
  kRegLastTag = 0x044,
  kRegJobsDone = 0x048,
  kRegSatTotal = 0x04c,
  kRegEccCorr = 0x050,
  kRegEccAddr = 0x054,
  kRegArrayBusy = 0x058,
  kRegGemmCycles = 0x05c,
  kRegJobCycles = 0x060,
  kRegFaultCount = 0x080,
  kRegFaultSel = 0x084,
  kRegFaultInfo = 0x088,
  kRegFaultAddrLo = 0x08c,
  kRegFaultAddrHi = 0x090,
  kRegFaultJob = 0x094,
  kRegFaultAck = 0x098,
  kRegFaultLost = 0x09c,
  kRegFaultDropped = 0x0a0,
};

constexpr uint32_t kCtrlEnable = 1;
constexpr uint32_t kCtrlEngineReset = 2;
constexpr uint32_t kCtrlAbort = 4;
constexpr uint32_t kStatusSweepDone = 1;
constexpr uint32_t kStatusBusy = 2;
constexpr uint32_t kStatusHalted = 4;
constexpr uint32_t kStatusResetting = 8;

struct FaultEntry {
  uint8_t unit = 0;
  uint8_t fault_class = 0;
  bool secondary = false;
  uint8_t code = 0;
  uint8_t attempt = 0;
  bool valid = false;
  uint64_t address = 0;
  uint32_t job = 0;
};

// writes that land in the memory the design sees and in the model's
struct DualMemory {
  Memory& design;
  Memory& model;
  void write(uint64_t address, const void* data, size_t bytes) {
    design.write(address, data, bytes);
    model.write(address, data, bytes);
  }
  void write8(uint64_t address, uint8_t value) {
    design.write8(address, value);
    model.write8(address, value);
  }
  void write32(uint64_t address, uint32_t value) {
    design.write32(address, value);
    model.write32(address, value);
  }
  uint8_t read8(uint64_t address) const { return design.read8(address); }
};

struct WriteAddress {
  uint64_t cycle = 0;
  unsigned id = 0;
  uint64_t address = 0;
  uint64_t presented = 0;  // cycle in which its valid rose
};

struct FaultWindow {
  uint64_t posted = 0;
  uint64_t quiet = 0;
};

class Env {
 public:
  Env(VerilatedContext* context, Vsmn_npu_top* dut, Report* report)
      : build{SMN_NUM_PE, SMN_PE_MULTS, SMN_SPAD_DEPTH},
        model(build),
        mem(report, report->seed() * 0x9e3779b9ull + 11),
        context_(context),
        dut_(dut),
        report_(report),
        bench_(context, dut, report, plusarg_u64(context, "max_cycles", 4000000)),
        random_(report->seed() * 31 + 7) {
    sram_problem = sram.discover(context, plusarg_str(context, "sram_scopes", ""));
    std::string list = plusarg_str(context, "sram_scopes_write", "");
    if (!list.empty() && !sram.write_list(list)) report->fail("cannot write %s", list.c_str());
  }

  Build build;
  Model model;
  AxiMemory mem;
  SramAccess sram;
  std::string sram_problem;
  DualMemory both{mem.memory, model.memory};
  std::vector<FaultWindow> fault_windows;
  std::vector<WriteAddress> writes;
  // cycles of completion-record write responses and of irq_done rising
  std::vector<uint64_t> record_responses;
  std::vector<uint64_t> done_rises;
  bool expect_orphans = false;
  unsigned lite_gap = 3;

  Report& report() { return *report_; }
  Random& random() { return random_; }
  uint64_t now() const { return bench_.cycle(); }
  bool running() const { return bench_.running(); }
  Vsmn_npu_top* dut() { return dut_; }
  VerilatedContext* context() { return context_; }

  // one clock edge with the memory, the register master and the monitors
  void cycle() {
    AxiPins pins;
    mem.drive(pins);
    drive_lite();
    apply(pins);
    dut_->eval();
    sample(pins);
    check_reset_quiet(pins);
    bool aw = pins.awvalid && pins.awready;
    unsigned awid = pins.awid;
    // AXI keeps a write address valid until it is taken, so the check below
    // goes by the cycle in which it was first presented
    if (!pins.awvalid) {
      aw_waiting_ = false;
    } else if (!aw_waiting_) {
      aw_waiting_ = true;
      aw_presented_ = now();
    }
    uint64_t aw_presented = aw_presented_;
    if (aw) aw_waiting_ = false;
    bool lite_aw = dut_->s_axil_awvalid && dut_->s_axil_awready;
    bool lite_w = dut_->s_axil_wvalid && dut_->s_axil_wready;
    bool lite_b = dut_->s_axil_bvalid && dut_->s_axil_bready;
    bool lite_ar = dut_->s_axil_arvalid && dut_->s_axil_arready;
    bool lite_r = dut_->s_axil_rvalid && dut_->s_axil_rready;
    uint32_t rdata = dut_->s_axil_rdata;
    unsigned rresp = dut_->s_axil_rresp;
    unsigned bresp = dut_->s_axil_bresp;
    bool lite_bvalid = dut_->s_axil_bvalid;
    bool lite_rvalid = dut_->s_axil_rvalid;
    bool irq_fault = dut_->irq_fault;
    bool irq_done = dut_->irq_done;
    bool record_response = pins.bvalid && pins.bready && pins.bid == 4;
    bool in_reset = !dut_->rst_n;

    top_trace().cycle = now();
    bench_.tick();
    mem.edge(pins, now());
    if (!in_reset) edge_lite(lite_aw, lite_w, lite_b, lite_ar, lite_r, rdata, rresp, bresp, lite_bvalid, lite_rvalid);
    watch_faults(irq_fault, aw, awid, aw_presented);
    if (aw) writes.push_back({now(), awid, pins.awaddr, aw_presented + 1});
    if (record_response) record_responses.push_back(now());
    if (irq_done && !irq_done_previous_) done_rises.push_back(now());
    irq_done_previous_ = irq_done;
    in_reset_previous_ = in_reset;
  }

  void idle(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && running(); ++i) cycle();
  }

  // rst_n low for some cycles; the memory system drops its transactions
  void reset(unsigned cycles = 8) {
    // +reset_assert_off=1 is for triage of checkers that fire on random state in reset
    bool quiet_reset = plusarg_u64(context_, "reset_assert_off", 0) != 0;
    if (quiet_reset) context_->assertOn(false);
    dut_->rst_n = 0;
    lite_ = LiteOp();
    lite_read_ = LiteOp();
    for (unsigned i = 0; i < cycles && running(); ++i) cycle();
    mem.reset();
    dut_->rst_n = 1;
    if (quiet_reset) {
      cycle();
      context_->assertOn(true);
    }
    model.reset();
    gate_open_ = true;
    fault_windows.clear();
  }

  // register port, as software uses it

  uint32_t read(uint32_t address) {
    start_read(address);
    while (lite_read_.active && running()) cycle();
    return lite_read_.data;
  }

  void write(uint32_t address, uint32_t data, uint32_t strobes = 0xf) {
    start_write(address, data, strobes);
    while (lite_.active && running()) cycle();
  }

  void start_read(uint32_t address, unsigned delay = 99) {
    lite_read_ = LiteOp();
    lite_read_.active = true;
    lite_read_.address = address;
    lite_read_.addr_delay = delay == 99 ? random_.below(lite_gap + 1) : delay;
  }

  void start_write(uint32_t address, uint32_t data, uint32_t strobes = 0xf, unsigned delay = 99) {
    lite_ = LiteOp();
    lite_.active = true;
    lite_.address = address;
    lite_.data = data;
    lite_.strobes = strobes;
    lite_.addr_delay = delay == 99 ? random_.below(lite_gap + 1) : delay;
    lite_.data_delay = delay == 99 ? random_.below(lite_gap + 1) : delay;
  }

  bool lite_busy() const { return lite_.active || lite_read_.active; }
  uint32_t last_read() const { return lite_read_.data; }
  uint64_t lite_read_accept_cycle() const { return lite_read_.accept_cycle; }
  uint64_t lite_write_accept_cycle() const { return lite_.accept_cycle; }
  uint64_t lite_write_data_cycle() const { return lite_.data_cycle; }

  bool wait_sweep(uint64_t limit = 20000) {
    uint64_t start = now();
    while (running() && now() - start < limit) {
      if (read(kRegStatus) & kStatusSweepDone) return true;
      idle(64);
    }
    report_->fail("sweep not done within %" PRIu64 " cycles", limit);
    return false;
  }

  // ring set-up and job submission

  void setup_ring(uint64_t base, unsigned size) {
    ring_base_ = base;
    ring_size_ = size;
    write(kRegRingBaseLo, static_cast<uint32_t>(base));
    write(kRegRingBaseHi, static_cast<uint32_t>(base >> 32) & 0xff);
    write(kRegRingSize, size);
    write(kRegIrqEnable, 3);
    write(kRegCtrl, kCtrlEnable);
    model.set_ring(base, size);
    tail_ = 0;
  }

  void poke(uint64_t address, const void* data, size_t bytes) {
    mem.memory.write(address, data, bytes);
    model.memory.write(address, data, bytes);
  }

  void poke32(uint64_t address, uint32_t value) {
    mem.memory.write32(address, value);
    model.memory.write32(address, value);
  }

  // images built off-line go into both memories
  void load_image(const Memory& image) {
    for (uint64_t page : image.page_numbers()) {
      std::vector<uint8_t> bytes(Memory::kPageBytes);
      image.read(page * Memory::kPageBytes, bytes.data(), bytes.size());
      poke(page * Memory::kPageBytes, bytes.data(), bytes.size());
    }
  }

  uint64_t slot_address(unsigned slot) const { return ring_base_ + 64ull * slot; }
  unsigned tail() const { return tail_; }
  // the ring's tail after a doorbell that moved it back, so that queue_job()
  // fills the next free slot and wait_idle() waits for that index
  void set_tail_index(unsigned tail) { tail_ = ring_size_ ? tail % ring_size_ : 0; }
  unsigned ring_size() const { return ring_size_; }

  // writes a descriptor into the next slot; the job starts at ring_doorbell()
  unsigned queue_job(const Descriptor& desc) {
    unsigned slot = tail_;
    auto words = desc.words();
    for (unsigned i = 0; i < 8; ++i) poke32(slot_address(slot) + 4 * i, words[i]);
    std::vector<uint8_t> clear(32, 0);
    poke(slot_address(slot) + 32, clear.data(), clear.size());
    tail_ = (tail_ + 1) % ring_size_;
    return slot;
  }

  void ring_doorbell() {
    write(kRegRingTail, tail_);
    model.set_tail(tail_);
  }

  // waits until the head reaches the tail and the engine is idle, clearing
  // the fault interrupt as software would
  bool wait_idle(uint64_t limit) {
    uint64_t start = now();
    while (running()) {
      if (dut_->irq_fault) write(kRegIrqStatus, 2);
      uint32_t head = read(kRegRingHead);
      uint32_t status = read(kRegStatus);
      if (head == tail_ && !(status & kStatusBusy)) return true;
      // a halted engine still retires its job, and BUSY clears once it has
      if ((status & kStatusHalted) && !(status & kStatusBusy)) return true;
      if (now() - start > limit) {
        report_->fail("jobs not done within %" PRIu64 " cycles: head %u tail %u status 0x%x, %u reads and %u writes outstanding, "
                      "%" PRIu64 " reads and %" PRIu64 " writes issued, last write address at %" PRIu64,
                      limit, head, tail_, status, mem.outstanding_reads(), mem.outstanding_writes(), mem.reads_issued(),
                      mem.writes_issued(), mem.last_aw_cycle());
        return false;
      }
      idle(100 + random_.below(100));
    }
    return false;
  }

  // checks against the model

  void run_model(const std::function<JobScript(unsigned slot)>& script = nullptr) {
    while (model.pending()) {
      unsigned slot = model.ring_head();
      results.push_back(model.run_job(script ? script(slot) : JobScript()));
    }
  }

  std::vector<JobResult> results;

  bool compare_memory(const char* what = "memory") {
    std::vector<uint64_t> pages = mem.memory.page_numbers();
    std::vector<uint64_t> more = model.memory.page_numbers();
    pages.insert(pages.end(), more.begin(), more.end());
    std::sort(pages.begin(), pages.end());
    pages.erase(std::unique(pages.begin(), pages.end()), pages.end());
    unsigned shown = 0;
    uint64_t differ = 0;
    for (uint64_t page : pages) {
      uint64_t base = page * Memory::kPageBytes;
      for (uint64_t i = 0; i < Memory::kPageBytes; ++i) {
        uint64_t address = base + i;
        if (model.dont_care.read8(address)) continue;
        uint8_t got = mem.memory.read8(address);
        uint8_t want = model.memory.read8(address);
        if (got != want) {
          ++differ;
          if (shown++ < 8) {
            std::printf("  %s 0x%010" PRIx64 ": got 0x%02x, expected 0x%02x\n", what, address, got, want);
          }
        }
      }
    }
    return report_->check(differ == 0, "%s: %" PRIu64 " bytes differ from the model", what, differ);
  }

  FaultEntry read_fault(unsigned index) {
    write(kRegFaultSel, index % 16);
    uint32_t info = read(kRegFaultInfo);
    FaultEntry entry;
    entry.unit = info & 0xf;
    entry.fault_class = (info >> 4) & 7;
    entry.secondary = (info >> 7) & 1;
    entry.code = (info >> 8) & 0xff;
    entry.attempt = (info >> 16) & 0xff;
    entry.valid = (info >> 31) & 1;
    entry.address = read(kRegFaultAddrLo) | (static_cast<uint64_t>(read(kRegFaultAddrHi) & 0xff) << 32);
    entry.job = read(kRegFaultJob);
    return entry;
  }

  // the newest entries of the fault log, oldest first
  std::vector<FaultEntry> fault_log() {
    uint32_t count = read(kRegFaultCount);
    std::vector<FaultEntry> entries;
    for (uint32_t n = count > 16 ? count - 16 : 0; n < count; ++n) entries.push_back(read_fault(n));
    return entries;
  }

  void check_registers() {
    report_->check_eq(read(kRegRingHead), model.ring_head(), "RING_HEAD");
    report_->check_eq(read(kRegLastStatus), model.last_status(), "LAST_STATUS");
    report_->check_eq(read(kRegLastTag), model.last_tag(), "LAST_TAG");
    report_->check_eq(read(kRegJobsDone), model.jobs_done(), "JOBS_DONE");
    uint32_t sat = read(kRegSatTotal);
    if (model.sat_total_exact()) {
      report_->check_eq(sat, model.sat_total(), "SAT_TOTAL");
    } else {
      report_->check(sat >= model.sat_total(), "SAT_TOTAL %u below the completed attempts' %u", sat, model.sat_total());
    }

    // primary entries match the model in order; secondary ones may come between
    uint32_t count = read(kRegFaultCount);
    report_->check(count >= model.fault_count(), "FAULT_COUNT %u below the model's %u", count, model.fault_count());
    std::vector<FaultEntry> log = fault_log();
    std::vector<FaultEntry> primary;
    for (const FaultEntry& entry : log) {
      report_->check(entry.valid, "fault log entry is not valid");
      if (!entry.secondary) primary.push_back(entry);
    }
    const auto& faults = model.faults();
    if (primary.size() != std::min<size_t>(faults.size(), 16)) {
      for (const FaultEntry& entry : log) {
        std::printf("  logged: code 0x%02x unit %u class %u%s attempt %u address 0x%" PRIx64 " job 0x%x\n", entry.code,
                    entry.unit, entry.fault_class, entry.secondary ? " secondary" : "", entry.attempt, entry.address,
                    entry.job);
      }
    }
    size_t secondary = count - std::min<size_t>(count, faults.size());
    if (secondary == 0 || count <= 16) {
      size_t take = std::min(primary.size(), faults.size());
      report_->check(primary.size() == std::min<size_t>(faults.size(), 16), "fault log holds %zu primary entries, expected %zu",
                     primary.size(), std::min<size_t>(faults.size(), 16));
      for (size_t i = 0; i < take; ++i) {
        const Fault& want = faults[faults.size() - take + i];
        const FaultEntry& got = primary[primary.size() - take + i];
        report_->check(got.code == want.code && got.unit == want.unit && got.fault_class == class_of(want.code) &&
                           got.address == want.address && got.attempt == want.attempt && got.job == want.job_tag,
                       "fault %zu: got code 0x%02x unit %u class %u attempt %u address 0x%" PRIx64 " job 0x%x, "
                       "expected code 0x%02x unit %u class %u attempt %u address 0x%" PRIx64 " job 0x%x",
                       i, got.code, got.unit, got.fault_class, got.attempt, got.address, got.job, want.code, want.unit,
                       class_of(want.code), want.attempt, want.address, want.job_tag);
      }
    }
  }

  bool check_quiet() {
    return report_->check(mem.outstanding() == 0 || expect_orphans, "%u AXI transactions outstanding at the end",
                          mem.outstanding());
  }

 private:
  struct LiteOp {
    bool active = false;
    uint32_t address = 0;
    uint32_t data = 0;
    uint32_t strobes = 0xf;
    unsigned addr_delay = 0;
    unsigned data_delay = 0;
    bool addr_done = false;
    bool data_done = false;
    uint64_t accept_cycle = 0;
    uint64_t data_cycle = 0;
  };

  void drive_lite() {
    dut_->s_axil_awvalid = lite_.active && !lite_.addr_done && lite_.addr_delay == 0;
    dut_->s_axil_awaddr = lite_.address;
    dut_->s_axil_awprot = 0;
    dut_->s_axil_wvalid = lite_.active && !lite_.data_done && lite_.data_delay == 0;
    dut_->s_axil_wdata = lite_.data;
    dut_->s_axil_wstrb = lite_.strobes;
    dut_->s_axil_bready = !random_.chance(25);
    dut_->s_axil_arvalid = lite_read_.active && !lite_read_.addr_done && lite_read_.addr_delay == 0;
    dut_->s_axil_araddr = lite_read_.address;
    dut_->s_axil_arprot = 0;
    dut_->s_axil_rready = !random_.chance(25);
  }

  void edge_lite(bool aw, bool w, bool b, bool ar, bool r, uint32_t rdata, unsigned rresp, unsigned bresp,
                 bool bvalid, bool rvalid) {
    if (lite_.active) {
      if (aw) {
        lite_.addr_done = true;
        lite_.accept_cycle = now();
      }
      if (w) {
        lite_.data_done = true;
        lite_.data_cycle = now();
      }
      if (lite_.addr_delay) --lite_.addr_delay;
      if (lite_.data_delay) --lite_.data_delay;
      if (b) {
        if (!lite_.addr_done || !lite_.data_done) report_->fail("register write response before its request");
        report_->check(bresp == 0, "register write response 0x%x", bresp);
        lite_.active = false;
      }
    } else if (bvalid) {
      report_->fail("register write response with no write at cycle %" PRIu64, now());
    }

    if (lite_read_.active) {
      if (ar) {
        lite_read_.addr_done = true;
        lite_read_.accept_cycle = now();
      }
      if (lite_read_.addr_delay) --lite_read_.addr_delay;
      if (r) {
        if (!lite_read_.addr_done) report_->fail("register read data before its address");
        report_->check(rresp == 0, "register read response 0x%x", rresp);
        lite_read_.data = rdata;
        lite_read_.active = false;
      }
    } else if (rvalid) {
      report_->fail("register read data with no read at cycle %" PRIu64, now());
    }
  }

  void apply(const AxiPins& pins) {
    dut_->m_axi_arready = pins.arready;
    dut_->m_axi_awready = pins.awready;
    dut_->m_axi_wready = pins.wready;
    dut_->m_axi_rvalid = pins.rvalid;
    dut_->m_axi_rid = pins.rid;
    for (unsigned i = 0; i < 8; ++i) {
      uint32_t word = 0;
      for (unsigned b = 0; b < 4; ++b) word |= static_cast<uint32_t>(pins.rdata[4 * i + b]) << (8 * b);
      dut_->m_axi_rdata[i] = word;
    }
    dut_->m_axi_rresp = pins.rresp;
    dut_->m_axi_rlast = pins.rlast;
    dut_->m_axi_bvalid = pins.bvalid;
    dut_->m_axi_bid = pins.bid;
    dut_->m_axi_bresp = pins.bresp;
  }

  void sample(AxiPins& pins) {
    pins.arvalid = dut_->m_axi_arvalid;
    pins.arid = dut_->m_axi_arid;
    pins.araddr = dut_->m_axi_araddr;
    pins.arlen = dut_->m_axi_arlen;
    pins.arsize = dut_->m_axi_arsize;
    pins.arburst = dut_->m_axi_arburst;
    pins.arcache = dut_->m_axi_arcache;
    pins.arprot = dut_->m_axi_arprot;
    pins.awvalid = dut_->m_axi_awvalid;
    pins.awid = dut_->m_axi_awid;
    pins.awaddr = dut_->m_axi_awaddr;
    pins.awlen = dut_->m_axi_awlen;
    pins.awsize = dut_->m_axi_awsize;
    pins.awburst = dut_->m_axi_awburst;
    pins.awcache = dut_->m_axi_awcache;
    pins.awprot = dut_->m_axi_awprot;
    pins.wvalid = dut_->m_axi_wvalid;
    for (unsigned i = 0; i < 8; ++i) {
      uint32_t word = dut_->m_axi_wdata[i];
      for (unsigned b = 0; b < 4; ++b) pins.wdata[4 * i + b] = static_cast<uint8_t>(word >> (8 * b));
    }
    pins.wstrb = dut_->m_axi_wstrb;
    pins.wlast = dut_->m_axi_wlast;
    pins.rready = dut_->m_axi_rready;
    pins.bready = dut_->m_axi_bready;
  }

  // no port takes or offers a transfer while the design is in reset
  void check_reset_quiet(const AxiPins& pins) {
    if (dut_->rst_n || !in_reset_previous_) return;
    bool quiet = !dut_->s_axil_awready && !dut_->s_axil_wready && !dut_->s_axil_arready && !dut_->s_axil_bvalid &&
                 !dut_->s_axil_rvalid && !pins.arvalid && !pins.awvalid && !pins.wvalid && !pins.rready &&
                 !pins.bready && !dut_->irq_done && !dut_->irq_fault;
    report_->check(quiet, "a port is active during reset at cycle %" PRIu64, now());
  }

  // From the fault interrupt until the port is quiet, no write address other
  // than a completion record may be presented. One presented before it may
  // still be taken.
  void watch_faults(bool irq_fault, bool aw, unsigned awid, uint64_t presented) {
    if (irq_fault && !irq_fault_previous_) {
      fault_windows.push_back({now(), 0});
      gate_open_ = false;
    }
    if (!gate_open_) {
      if (aw && awid != 4 && presented + 1 >= fault_windows.back().posted) {
        report_->fail("write address on ID %u presented at cycle %" PRIu64 " after the fault was posted at %" PRIu64,
                      awid, presented + 1, fault_windows.back().posted);
      }
      if (mem.outstanding() == 0 || (expect_orphans && mem.outstanding() <= 1)) {
        gate_open_ = true;
        fault_windows.back().quiet = now();
      }
    }
    irq_fault_previous_ = irq_fault;
  }

  VerilatedContext* context_;
  Vsmn_npu_top* dut_;
  Report* report_;
  Bench<Vsmn_npu_top> bench_;
  Random random_;
  LiteOp lite_;
  LiteOp lite_read_;
  uint64_t ring_base_ = 0;
  unsigned ring_size_ = 0;
  unsigned tail_ = 0;
  bool in_reset_previous_ = false;
  bool irq_fault_previous_ = false;
  bool irq_done_previous_ = false;
  bool gate_open_ = true;
  bool aw_waiting_ = false;
  uint64_t aw_presented_ = 0;
};

}  // namespace smn

#endif
