#include <deque>
#include <map>
#include <memory>
#include <optional>

#include "Vsmn_model_shell.h"
#include "smn_axi_mem.h"
#include "smn_tb.h"

using namespace smn;

namespace {

struct Pending {
  unsigned id;
  uint64_t address;
  unsigned len;
  unsigned beats = 0;
  std::vector<uint8_t> data;
};

// a well-behaved master: random bursts on IDs 0 to 3, never two on one range
class Master {
 public:
  Master(Report* report, AxiMemory* mem, uint64_t seed) : report_(report), mem_(mem), random_(seed) {}

  Memory reference;
  unsigned reads_done = 0;
  unsigned writes_done = 0;
  unsigned interleaved = 0;
  unsigned error_beats = 0;
  uint64_t cycle = 0;

  void step(bool issue) {
    AxiPins pins;
    if (issue && !ar_ && random_.chance(40)) new_read();
    if (issue && !aw_ && random_.chance(30)) new_write();
    pins.arvalid = ar_.has_value();
    if (ar_) {
      pins.arid = ar_->id;
      pins.araddr = ar_->address;
      pins.arlen = ar_->len;
    }
    pins.arsize = pins.awsize = 5;
    pins.arburst = pins.awburst = 1;
    pins.arcache = pins.awcache = 3;
    pins.awvalid = aw_.has_value();
    if (aw_) {
      pins.awid = aw_->id;
      pins.awaddr = aw_->address;
      pins.awlen = aw_->len;
    }
    if (!wdata_.empty()) {
      Pending& burst = wdata_.front();
      pins.wvalid = true;
      std::copy_n(&burst.data[burst.beats * kBeatBytes], kBeatBytes, pins.wdata.begin());
      pins.wstrb = 0xffffffffu;
      pins.wlast = burst.beats == burst.len;
    }
    pins.rready = random_.chance(80);
    pins.bready = random_.chance(80);

    mem_->drive(pins);
    ++cycle;

    if (pins.arvalid && pins.arready) {
      reads_[ar_->id].push_back(*ar_);
      ar_.reset();
    }
    if (pins.awvalid && pins.awready) {
      wdata_.push_back(*aw_);
      writes_[aw_->id].push_back(*aw_);
      aw_.reset();
    }
    if (pins.wvalid && pins.wready) {
      Pending& burst = wdata_.front();
      if (++burst.beats > burst.len) wdata_.pop_front();
    }
    if (pins.rvalid && pins.rready) take_read(pins);
    if (pins.bvalid && pins.bready) take_write(pins);
    mem_->edge(pins, cycle);
  }

  bool idle() const {
    for (const auto& entry : reads_) {
      if (!entry.second.empty()) return false;
    }
    for (const auto& entry : writes_) {
      if (!entry.second.empty()) return false;
    }
    return !ar_ && !aw_ && wdata_.empty();
  }

 private:
  uint64_t random_burst(unsigned& len) {
    len = random_.below(8);
    uint64_t address = 0x0500000000ull + 32ull * random_.below(2048);
    if ((address % 4096) + (len + 1) * kBeatBytes > 4096) len = static_cast<unsigned>((4096 - address % 4096) / kBeatBytes) - 1;
    return address;
  }

  bool busy(uint64_t address, unsigned len) const {
    uint64_t high = address + (len + 1) * kBeatBytes;
    for (const auto* map : {&reads_, &writes_}) {
      for (const auto& entry : *map) {
        for (const auto& burst : entry.second) {
          if (address < burst.address + (burst.len + 1) * kBeatBytes && burst.address < high) return true;
        }
      }
    }
    for (const auto& burst : wdata_) {
      if (address < burst.address + (burst.len + 1) * kBeatBytes && burst.address < high) return true;
    }
    for (const auto* burst : {ar_ ? &*ar_ : nullptr, aw_ ? &*aw_ : nullptr}) {
      if (burst && address < burst->address + (burst->len + 1) * kBeatBytes && burst->address < high) return true;
    }
    return false;
  }

  static unsigned count(const std::map<unsigned, std::deque<Pending>>& map) {
    unsigned total = 0;
    for (const auto& entry : map) total += static_cast<unsigned>(entry.second.size());
    return total;
  }

  void new_read() {
    if (count(reads_) >= kMaxOutstanding) return;
    unsigned len;
    uint64_t address = random_burst(len);
    if (busy(address, len)) return;
    Pending burst{random_.below(3), address, len};
    burst.data.resize((len + 1) * kBeatBytes);
    reference.read(address, burst.data.data(), burst.data.size());
    ar_ = burst;
  }

  void new_write() {
    if (count(writes_) >= kMaxOutstanding) return;
    unsigned len;
    uint64_t address = random_burst(len);
    if (busy(address, len)) return;
    Pending burst{3, address, len};
    burst.data.resize((len + 1) * kBeatBytes);
    for (auto& value : burst.data) value = static_cast<uint8_t>(random_.next());
    aw_ = burst;
  }

  void take_read(const AxiPins& pins) {
    auto& queue = reads_[pins.rid];
    if (!report_->check(!queue.empty(), "read data on ID %u with nothing outstanding", pins.rid)) return;
    Pending& burst = queue.front();
    if (last_rid_ >= 0 && static_cast<unsigned>(last_rid_) != pins.rid && last_open_) ++interleaved;
    if (pins.rresp != 0) {
      ++error_beats;
    } else {
      bool same = std::equal(pins.rdata.begin(), pins.rdata.end(), burst.data.begin() + burst.beats * kBeatBytes);
      report_->check(same, "read data of 0x%llx beat %u", static_cast<unsigned long long>(burst.address), burst.beats);
    }
    report_->check(pins.rlast == (burst.beats == burst.len), "rlast on beat %u of %u", burst.beats, burst.len + 1);
    last_rid_ = static_cast<int>(pins.rid);
    last_open_ = burst.beats != burst.len;
    if (burst.beats++ == burst.len) {
      queue.pop_front();
      ++reads_done;
    }
  }

  void take_write(const AxiPins& pins) {
    auto& queue = writes_[pins.bid];
    if (!report_->check(!queue.empty(), "write response on ID %u with nothing outstanding", pins.bid)) return;
    Pending& burst = queue.front();
    if (pins.bresp == 0) reference.write(burst.address, burst.data.data(), burst.data.size());
    queue.pop_front();
    ++writes_done;
  }

  Report* report_;
  AxiMemory* mem_;
  Random random_;
  std::optional<Pending> ar_;
  std::optional<Pending> aw_;
  std::deque<Pending> wdata_;
  std::map<unsigned, std::deque<Pending>> reads_;
  std::map<unsigned, std::deque<Pending>> writes_;
  int last_rid_ = -1;
  bool last_open_ = false;
};

void traffic(Report& report) {
  AxiMemory mem(&report, report.seed());
  Master master(&report, &mem, report.seed() + 1);
  for (uint64_t a = 0; a < 2048 * 32; a += 4) {
    uint32_t value = static_cast<uint32_t>(a * 2654435761u);
    mem.memory.write32(0x0500000000ull + a, value);
    master.reference.write32(0x0500000000ull + a, value);
  }
  mem.error_rules.push_back({false, 0x0500000000ull, 0x0500000000ull + 32 * 2048, 1, 2, 2, 3});
  for (int i = 0; i < 20000; ++i) master.step(true);
  for (int i = 0; i < 5000 && !master.idle(); ++i) master.step(false);
  report.check(master.idle(), "traffic drained");
  report.check(master.reads_done > 500 && master.writes_done > 500, "bursts done: %u reads, %u writes",
               master.reads_done, master.writes_done);
  report.check(master.interleaved > 0, "read data of different IDs interleaved");
  report.check_eq(master.error_beats, 3, "error beats given");
  report.check_eq(mem.errors.size(), 3, "error events logged");
  bool same = true;
  for (uint64_t a = 0; a < 2048 * 32; ++a) same = same && mem.memory.read8(0x0500000000ull + a) == master.reference.read8(0x0500000000ull + a);
  report.check(same, "memory holds every acknowledged write");
}

void held(Report& report) {
  AxiMemory mem(&report, report.seed() + 5);
  mem.hold_rules.push_back({false, 0x0600000000ull, 0x0600000020ull, -1, 1});
  AxiPins pins;
  pins.arvalid = true;
  pins.arid = 1;
  pins.araddr = 0x0600000000ull;
  pins.arsize = 5;
  pins.arburst = 1;
  pins.arcache = 3;
  pins.rready = true;
  uint64_t cycle = 0;
  bool returned = false;
  for (; cycle < 2000; ++cycle) {
    mem.drive(pins);
    if (pins.arvalid && pins.arready) {
      mem.edge(pins, cycle);
      pins.arvalid = false;
      continue;
    }
    returned = returned || pins.rvalid;
    if (cycle == 1500) mem.release_held();
    if (pins.rvalid && cycle < 1500) break;
    mem.edge(pins, cycle);
  }
  report.check(returned, "held read returned after release");
  report.check_eq(mem.outstanding(), 0, "held read completed");
  report.check_eq(mem.held_addresses.size(), 1, "held read logged");
}

// the monitor must flag a burst across 4 KiB and partial strobes
void monitor(Report& report, VerilatedContext* context) {
  Report probe(context, "probe");
  AxiMemory mem(&probe, 3);
  AxiPins pins;
  pins.arvalid = true;
  pins.araddr = 0x0700000fc0ull;
  pins.arlen = 3;
  pins.arsize = 5;
  pins.arburst = 1;
  pins.arcache = 3;
  for (uint64_t cycle = 0; cycle < 50 && pins.arvalid; ++cycle) {
    mem.drive(pins);
    bool taken = pins.arready;
    mem.edge(pins, cycle);
    if (taken) pins.arvalid = false;
  }
  report.check(probe.failures() >= 1, "4 KiB crossing not flagged");
  unsigned before = probe.failures();
  AxiPins write;
  write.awvalid = true;
  write.awid = 3;
  write.awaddr = 0x0700002000ull;
  write.awsize = 5;
  write.awburst = 1;
  write.awcache = 3;
  write.wvalid = true;
  write.wstrb = 0xffff;
  write.wlast = true;
  bool sent = false;
  for (uint64_t cycle = 100; cycle < 200 && !sent; ++cycle) {
    mem.drive(write);
    bool aw = write.awvalid && write.awready;
    sent = write.wvalid && write.wready;
    mem.edge(write, cycle);
    if (aw) write.awvalid = false;
  }
  report.check(probe.failures() > before, "partial write strobes not flagged");
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Report report(context.get(), "axi_mem_selftest");
  traffic(report);
  held(report);
  monitor(report, context.get());
  return report.finish();
}
