#ifndef SMN_AXI_MEM_H
#define SMN_AXI_MEM_H

#include <array>
#include <cinttypes>
#include <deque>
#include <limits>
#include <map>
#include <vector>

#include "smn_memory.h"
#include "smn_tb.h"

namespace smn {

constexpr unsigned kBeatBytes = 32;
constexpr unsigned kMaxOutstanding = 32;
constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

// an error response on bursts that touch [low, high)
struct ErrorRule {
  bool write = false;
  uint64_t low = 0;
  uint64_t high = 0;
  int id = -1;
  int beat = -1;  // read beat that carries the error, -1 for the last
  uint8_t resp = 2;
  int count = 1;  // bursts still to hit, -1 for every one
};

// a response held back until released
struct HoldRule {
  bool write = false;
  uint64_t low = 0;
  uint64_t high = 0;
  int id = -1;
  int count = 1;
  bool data = false;  // a write burst's data instead: WREADY low from its address on
};

struct ReadAddress {
  uint64_t cycle = 0;
  unsigned id = 0;
  uint64_t address = 0;
  uint64_t presented = 0;  // cycle in which its valid rose
};

struct ErrorEvent {
  uint64_t cycle = 0;
  bool write = false;
  unsigned id = 0;
  uint64_t address = 0;
  uint8_t resp = 0;
};

struct MemSettings {
  unsigned read_latency_min = 4;
  unsigned read_latency_max = 40;
  unsigned write_latency_min = 4;
  unsigned write_latency_max = 40;
  unsigned ar_stall = 20;  // percent of cycles each ready or valid is held low
  unsigned aw_stall = 20;
  unsigned w_stall = 20;
  unsigned r_gap = 20;
  unsigned b_gap = 20;
  unsigned interleave = 30;  // percent chance to switch ID between read beats
};

// Inputs and outputs of the AXI memory port at one clock edge. The slave
// fills the inputs, the design the outputs.
struct AxiPins {
  // master to slave
  bool arvalid = false;
  unsigned arid = 0;
  uint64_t araddr = 0;
  unsigned arlen = 0, arsize = 0, arburst = 0, arcache = 0, arprot = 0;
  bool awvalid = false;
  unsigned awid = 0;
  uint64_t awaddr = 0;
  unsigned awlen = 0, awsize = 0, awburst = 0, awcache = 0, awprot = 0;
  bool wvalid = false;
  std::array<uint8_t, kBeatBytes> wdata{};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool rready = false;
  bool bready = false;
  // slave to master
  bool arready = false;
  bool awready = false;
  bool wready = false;
  bool rvalid = false;
  unsigned rid = 0;
  std::array<uint8_t, kBeatBytes> rdata{};
  unsigned rresp = 0;
  bool rlast = false;
  bool bvalid = false;
  unsigned bid = 0;
  unsigned bresp = 0;
};

class AxiMemory {
 public:
  AxiMemory(Report* report, uint64_t seed) : report_(report), random_(seed) {}

  Memory memory;
  MemSettings settings;
  std::vector<ErrorRule> error_rules;
  std::vector<HoldRule> hold_rules;
  std::vector<ErrorEvent> errors;
  std::vector<uint64_t> held_addresses;
  // every read burst accepted, oldest first
  std::vector<ReadAddress> read_addresses;
  // address ranges the design must never touch
  std::vector<std::pair<uint64_t, uint64_t>> forbidden;
  bool check_hazards = true;
  // a design in reset may drop its valids and cut a write burst short
  bool in_reset = false;

  // drops every transaction, as the memory system does on the design's reset
  void reset() {
    reads_.clear();
    writes_.clear();
    read_order_.clear();
    write_data_order_.clear();
    current_read_id_ = -1;
    wready_held_ = false;
    r_presented_ = false;
    b_presented_ = false;
    w_in_burst_ = false;
    ar_waiting_ = false;
    previous_ = AxiPins();
  }

  void release_held() {
    wready_held_ = false;
    for (auto& entry : reads_) {
      for (auto& burst : entry.second) {
        if (burst.held) {
          burst.held = false;
          burst.ready_cycle = cycle_ + 1;
        }
      }
    }
    for (auto& entry : writes_) {
      for (auto& burst : entry.second) {
        if (!burst.held) continue;
        burst.held = false;
        if (burst.beats > burst.len) burst.ready_cycle = cycle_ + 1;
      }
    }
  }

  // releases only the held bursts that start in [low, high)
  void release_held(bool write, uint64_t low, uint64_t high) {
    if (!write) {
      for (auto& entry : reads_) {
        for (auto& burst : entry.second) {
          if (burst.held && burst.address >= low && burst.address < high) {
            burst.held = false;
            burst.ready_cycle = cycle_ + 1;
          }
        }
      }
      return;
    }
    if (wready_held_address_ >= low && wready_held_address_ < high) wready_held_ = false;
    for (auto& entry : writes_) {
      for (auto& burst : entry.second) {
        if (!burst.held || burst.address < low || burst.address >= high) continue;
        burst.held = false;
        if (burst.beats > burst.len) burst.ready_cycle = cycle_ + 1;
      }
    }
  }

  // cycles of the logged read beats in [low, high), oldest first
  std::vector<uint64_t> beat_cycles(uint64_t low, uint64_t high) const {
    std::vector<uint64_t> cycles;
    for (const auto& entry : beat_log_) {
      if (entry.address < high && entry.address + kBeatBytes > low) cycles.push_back(entry.cycle);
    }
    return cycles;
  }

  unsigned outstanding_reads() const { return count(reads_); }
  unsigned outstanding_writes() const { return count(writes_); }
  unsigned outstanding() const { return outstanding_reads() + outstanding_writes(); }
  uint64_t reads_issued() const { return reads_issued_; }
  uint64_t writes_issued() const { return writes_issued_; }
  uint64_t last_aw_cycle() const { return last_aw_cycle_; }
  unsigned last_aw_id() const { return last_aw_id_; }
  // last read beat delivered in [low, high) before a cycle
  uint64_t last_beat_cycle(uint64_t low, uint64_t high, uint64_t before = kNever) const {
    uint64_t last = 0;
    for (const auto& entry : beat_log_) {
      if (entry.cycle < before && entry.address < high && entry.address + kBeatBytes > low) {
        last = std::max(last, entry.cycle);
      }
    }
    return last;
  }
  void log_beats(bool enable) { log_beats_ = enable; }

  // slave outputs for this cycle
  void drive(AxiPins& pins) {
    pins.arready = !random_.chance(settings.ar_stall);
    pins.awready = !random_.chance(settings.aw_stall);

    pins.wready = false;
    if (!write_data_order_.empty() && !wready_held_ && !random_.chance(settings.w_stall)) pins.wready = true;

    if (!r_presented_) choose_read_beat();
    pins.rvalid = r_presented_;
    if (r_presented_) {
      const ReadBurst& burst = reads_[r_id_].front();
      pins.rid = r_id_;
      unsigned beat = burst.beats_sent;
      std::copy_n(&burst.data[beat * kBeatBytes], kBeatBytes, pins.rdata.begin());
      pins.rresp = beat == burst.error_beat ? burst.error_resp : 0;
      pins.rlast = beat == burst.len;
    }

    if (!b_presented_) choose_write_response();
    pins.bvalid = b_presented_;
    if (b_presented_) {
      const WriteBurst& burst = writes_[b_id_].front();
      pins.bid = b_id_;
      pins.bresp = burst.resp;
    }
  }

  // handshakes of the edge, with the pins as they stood just before it
  void edge(const AxiPins& pins, uint64_t cycle) {
    cycle_ = cycle;
    check_stable(pins);

    if (!pins.arvalid) {
      ar_waiting_ = false;
    } else if (!ar_waiting_) {
      ar_waiting_ = true;
      ar_presented_ = cycle;
    }
    if (pins.arvalid && pins.arready) {
      accept_read(pins);
      ar_waiting_ = false;
    }
    if (pins.awvalid && pins.awready) accept_write(pins);

    if (!in_reset && w_in_burst_ && !pins.wvalid) report_->fail("write data gap at cycle %" PRIu64, cycle);
    if (pins.wvalid && pins.wready) accept_data(pins);

    if (pins.rvalid && pins.rready) {
      ReadBurst& burst = reads_[r_id_].front();
      if (log_beats_) beat_log_.push_back({cycle, burst.address + burst.beats_sent * kBeatBytes});
      if (burst.beats_sent == burst.error_beat) {
        errors.push_back({cycle, false, r_id_, burst.address, static_cast<uint8_t>(burst.error_resp)});
      }
      if (burst.beats_sent == burst.len) {
        reads_[r_id_].pop_front();
        erase_order(read_order_, r_id_);
        current_read_id_ = -1;
      } else {
        ++burst.beats_sent;
        current_read_id_ = static_cast<int>(r_id_);
      }
      r_presented_ = false;
    }

    if (pins.bvalid && pins.bready) {
      WriteBurst& burst = writes_[b_id_].front();
      if (burst.resp == 0) memory.write(burst.address, burst.data.data(), burst.data.size());
      if (burst.resp != 0) errors.push_back({cycle, true, b_id_, burst.address, static_cast<uint8_t>(burst.resp)});
      writes_[b_id_].pop_front();
      b_presented_ = false;
    }
    previous_ = pins;
  }

 private:
  struct ReadBurst {
    uint64_t address = 0;
    unsigned len = 0;
    uint64_t ready_cycle = 0;
    unsigned beats_sent = 0;
    unsigned error_beat = 99;
    unsigned error_resp = 0;
    bool held = false;
    std::vector<uint8_t> data;
  };

  struct WriteBurst {
    uint64_t address = 0;
    unsigned len = 0;
    unsigned beats = 0;
    uint64_t ready_cycle = kNever;
    unsigned resp = 0;
    bool held = false;
    std::vector<uint8_t> data;
  };

  struct BeatEntry {
    uint64_t cycle;
    uint64_t address;
  };

  template <class Map>
  static unsigned count(const Map& map) {
    unsigned total = 0;
    for (const auto& entry : map) total += static_cast<unsigned>(entry.second.size());
    return total;
  }

  static void erase_order(std::deque<unsigned>& order, unsigned id) {
    for (auto it = order.begin(); it != order.end(); ++it) {
      if (*it == id) {
        order.erase(it);
        return;
      }
    }
  }

  unsigned latency(unsigned low, unsigned high) { return low + random_.below(high - low + 1); }

  void check_burst(const char* kind, uint64_t address, unsigned len, unsigned size, unsigned burst,
                   unsigned cache, unsigned prot) {
    bool ok = size == 5 && burst == 1 && len <= 7 && address % kBeatBytes == 0 &&
              (address % 4096) + (len + 1) * kBeatBytes <= 4096 && cache == 3 && prot == 0;
    if (!ok) {
      report_->fail("%s burst breaks the port rules at cycle %" PRIu64 ": address 0x%" PRIx64
                    " len %u size %u burst %u cache %u prot %u",
                    kind, cycle_, address, len, size, burst, cache, prot);
    }
    for (const auto& range : forbidden) {
      if (address < range.second && address + (len + 1) * kBeatBytes > range.first) {
        report_->fail("%s burst at 0x%" PRIx64 " touches a range the design must not use", kind, address);
      }
    }
  }

  bool overlaps_writes(uint64_t low, uint64_t high) const {
    for (const auto& entry : writes_) {
      for (const auto& burst : entry.second) {
        if (low < burst.address + (burst.len + 1) * kBeatBytes && burst.address < high) return true;
      }
    }
    return false;
  }

  bool overlaps_reads(uint64_t low, uint64_t high) const {
    for (const auto& entry : reads_) {
      for (const auto& burst : entry.second) {
        if (low < burst.address + (burst.len + 1) * kBeatBytes && burst.address < high) return true;
      }
    }
    return false;
  }

  void accept_read(const AxiPins& pins) {
    check_burst("read", pins.araddr, pins.arlen, pins.arsize, pins.arburst, pins.arcache, pins.arprot);
    if (pins.arid > 2) report_->fail("read on write-only ID %u at cycle %" PRIu64, pins.arid, cycle_);
    uint64_t high = pins.araddr + (pins.arlen + 1) * kBeatBytes;
    if (check_hazards && overlaps_writes(pins.araddr, high)) {
      report_->fail("read of 0x%" PRIx64 " issued while a write to it is outstanding, cycle %" PRIu64,
                    pins.araddr, cycle_);
    }

    ReadBurst burst;
    burst.address = pins.araddr;
    burst.len = pins.arlen & 7;
    burst.ready_cycle = cycle_ + latency(settings.read_latency_min, settings.read_latency_max);
    burst.data.resize((burst.len + 1) * kBeatBytes);
    memory.read(burst.address, burst.data.data(), burst.data.size());
    for (auto& rule : error_rules) {
      if (rule.write || rule.count == 0 || (rule.id >= 0 && static_cast<unsigned>(rule.id) != pins.arid)) continue;
      if (burst.address < rule.high && high > rule.low) {
        burst.error_beat = rule.beat < 0 ? burst.len : std::min<unsigned>(rule.beat, burst.len);
        burst.error_resp = rule.resp;
        if (rule.count > 0) --rule.count;
        break;
      }
    }
    for (auto& rule : hold_rules) {
      if (rule.write || rule.count == 0 || (rule.id >= 0 && static_cast<unsigned>(rule.id) != pins.arid)) continue;
      if (burst.address < rule.high && high > rule.low) {
        burst.held = true;
        burst.ready_cycle = kNever;
        held_addresses.push_back(burst.address);
        if (rule.count > 0) --rule.count;
        break;
      }
    }
    reads_[pins.arid].push_back(burst);
    read_order_.push_back(pins.arid);
    read_addresses.push_back({cycle_, pins.arid, pins.araddr, ar_presented_});
    ++reads_issued_;
    if (outstanding_reads() > kMaxOutstanding) {
      report_->fail("%u read bursts outstanding at cycle %" PRIu64, outstanding_reads(), cycle_);
    }
  }

  void accept_write(const AxiPins& pins) {
    check_burst("write", pins.awaddr, pins.awlen, pins.awsize, pins.awburst, pins.awcache, pins.awprot);
    if (pins.awid != 3 && pins.awid != 4) report_->fail("write on read-only ID %u at cycle %" PRIu64, pins.awid, cycle_);
    if (pins.awid == 4 && pins.awlen != 0) report_->fail("completion record of %u beats", pins.awlen + 1);
    uint64_t high = pins.awaddr + (pins.awlen + 1) * kBeatBytes;
    if (check_hazards && overlaps_reads(pins.awaddr, high)) {
      report_->fail("write to 0x%" PRIx64 " issued while a read of it is outstanding, cycle %" PRIu64,
                    pins.awaddr, cycle_);
    }

    WriteBurst burst;
    burst.address = pins.awaddr;
    burst.len = pins.awlen & 7;
    for (auto& rule : error_rules) {
      if (!rule.write || rule.count == 0 || (rule.id >= 0 && static_cast<unsigned>(rule.id) != pins.awid)) continue;
      if (burst.address < rule.high && high > rule.low) {
        burst.resp = rule.resp;
        if (rule.count > 0) --rule.count;
        break;
      }
    }
    for (auto& rule : hold_rules) {
      if (!rule.write || rule.count == 0 || (rule.id >= 0 && static_cast<unsigned>(rule.id) != pins.awid)) continue;
      if (burst.address < rule.high && high > rule.low) {
        if (rule.data) {
          wready_held_ = true;
          wready_held_address_ = burst.address;
        } else {
          burst.held = true;
        }
        held_addresses.push_back(burst.address);
        if (rule.count > 0) --rule.count;
        break;
      }
    }
    writes_[pins.awid].push_back(burst);
    write_data_order_.push_back({pins.awid, static_cast<unsigned>(writes_[pins.awid].size() - 1)});
    ++writes_issued_;
    last_aw_cycle_ = cycle_;
    last_aw_id_ = pins.awid;
    if (outstanding_writes() > kMaxOutstanding) {
      report_->fail("%u write bursts outstanding at cycle %" PRIu64, outstanding_writes(), cycle_);
    }
  }

  void accept_data(const AxiPins& pins) {
    if (write_data_order_.empty()) {
      report_->fail("write data accepted with no burst at cycle %" PRIu64, cycle_);
      return;
    }
    auto& target = write_data_order_.front();
    WriteBurst* burst = nullptr;
    unsigned seen = 0;
    for (auto& candidate : writes_[target.first]) {
      if (candidate.beats <= candidate.len && candidate.ready_cycle == kNever) {
        burst = &candidate;
        break;
      }
      ++seen;
    }
    if (!burst) {
      report_->fail("write data with no open burst at cycle %" PRIu64, cycle_);
      return;
    }
    if (pins.wstrb != 0xffffffffu) report_->fail("write strobes 0x%08x at cycle %" PRIu64, pins.wstrb, cycle_);
    bool last = burst->beats == burst->len;
    if (pins.wlast != last) report_->fail("wlast %d on beat %u of %u at cycle %" PRIu64, pins.wlast, burst->beats, burst->len + 1, cycle_);
    burst->data.insert(burst->data.end(), pins.wdata.begin(), pins.wdata.end());
    ++burst->beats;
    w_in_burst_ = !last;
    if (last) {
      burst->ready_cycle = burst->held ? kNever - 1 : cycle_ + latency(settings.write_latency_min, settings.write_latency_max);
      write_data_order_.pop_front();
    }
  }

  void choose_read_beat() {
    std::vector<unsigned> ready;
    for (auto& entry : reads_) {
      if (!entry.second.empty() && !entry.second.front().held && entry.second.front().ready_cycle <= cycle_ + 1) {
        ready.push_back(entry.first);
      }
    }
    if (ready.empty() || random_.chance(settings.r_gap)) return;
    unsigned pick = ready[random_.below(static_cast<uint32_t>(ready.size()))];
    if (current_read_id_ >= 0 && !random_.chance(settings.interleave)) {
      for (unsigned id : ready) {
        if (static_cast<int>(id) == current_read_id_) pick = id;
      }
    }
    r_id_ = pick;
    r_presented_ = true;
  }

  void choose_write_response() {
    std::vector<unsigned> ready;
    for (auto& entry : writes_) {
      if (entry.second.empty()) continue;
      const WriteBurst& burst = entry.second.front();
      if (!burst.held && burst.ready_cycle != kNever && burst.ready_cycle <= cycle_ + 1) ready.push_back(entry.first);
    }
    if (ready.empty() || random_.chance(settings.b_gap)) return;
    b_id_ = ready[random_.below(static_cast<uint32_t>(ready.size()))];
    b_presented_ = true;
  }

  void check_stable(const AxiPins& pins) {
    if (in_reset) return;
    if (previous_.arvalid && !previous_.arready &&
        (!pins.arvalid || pins.araddr != previous_.araddr || pins.arid != previous_.arid || pins.arlen != previous_.arlen)) {
      report_->fail("read address changed or dropped before its handshake at cycle %" PRIu64, cycle_);
    }
    if (previous_.awvalid && !previous_.awready &&
        (!pins.awvalid || pins.awaddr != previous_.awaddr || pins.awid != previous_.awid || pins.awlen != previous_.awlen)) {
      report_->fail("write address changed or dropped before its handshake at cycle %" PRIu64, cycle_);
    }
    if (previous_.wvalid && !previous_.wready && (!pins.wvalid || pins.wdata != previous_.wdata || pins.wlast != previous_.wlast)) {
      report_->fail("write data changed or dropped before its handshake at cycle %" PRIu64, cycle_);
    }
  }

  Report* report_;
  Random random_;
  uint64_t cycle_ = 0;
  bool ar_waiting_ = false;
  uint64_t ar_presented_ = 0;
  std::map<unsigned, std::deque<ReadBurst>> reads_;
  std::map<unsigned, std::deque<WriteBurst>> writes_;
  std::deque<unsigned> read_order_;
  std::deque<std::pair<unsigned, unsigned>> write_data_order_;
  int current_read_id_ = -1;
  bool r_presented_ = false;
  unsigned r_id_ = 0;
  bool b_presented_ = false;
  unsigned b_id_ = 0;
  bool w_in_burst_ = false;
  bool wready_held_ = false;
  uint64_t wready_held_address_ = 0;
  AxiPins previous_;
  uint64_t reads_issued_ = 0;
  uint64_t writes_issued_ = 0;
  uint64_t last_aw_cycle_ = 0;
  unsigned last_aw_id_ = 0;
  bool log_beats_ = false;
  std::vector<BeatEntry> beat_log_;
};

}  // namespace smn

#endif
