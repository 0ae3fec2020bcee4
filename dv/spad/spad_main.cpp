#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <set>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vsmn_spad_tb.h"
#include "ram_hook.h"
#include "spad_ref.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef SPAD_DEPTH
#define SPAD_DEPTH 2048
#endif

using spad_ref::Event;
using spad_ref::kNumPorts;
using spad_ref::Outcome;
using spad_ref::Request;

namespace {

constexpr int kReadLatency = 5;
constexpr int kArbBound = 32;
// a request is granted within this many cycles of its handshake: a head
// waits at most 20 cycles, and a request behind another head of its port
// waits for that one first
constexpr int kEntryBound = 41;
// cycles from a grant to its response
constexpr int kGrantToData = 4;
constexpr int kSweepCycles = 2048;
constexpr uint64_t kEventDeadline = 200;
constexpr uint64_t kQuietCycles = 8;
const char* kPortName[kNumPorts] = {"str", "tld", "rqr", "rqw", "smx", "lnm", "dmar", "dmaw", "erw"};
// a write is acknowledged within this many cycles of its handshake or of
// the last event it waits for, whichever is later
constexpr uint64_t kWackDeadline = 24;

std::string g_test = "spad";

[[noreturn]] void fail(const std::string& reason) {
  std::printf("FAIL %s: %s\n", g_test.c_str(), reason.c_str());
  std::fflush(stdout);
  std::exit(1);
}

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

template <size_t N>
void put_bytes(VlWide<N>& port, const uint8_t* bytes, int count) {
  for (size_t word = 0; word < N; ++word) {
    uint32_t value = 0;
    for (int index = 0; index < 4; ++index) {
      int position = static_cast<int>(word) * 4 + index;
      if (position < count) value |= static_cast<uint32_t>(bytes[position]) << (8 * index);
    }
    port[word] = value;
  }
}

template <size_t N>
void get_bytes(const VlWide<N>& port, uint8_t* bytes) {
  for (size_t word = 0; word < N; ++word) {
    for (int index = 0; index < 4; ++index) {
      bytes[word * 4 + index] = static_cast<uint8_t>(port[word] >> (8 * index));
    }
  }
}

struct Traffic {
  double start[kNumPorts] = {};
  double param = 0.05;
  double write = 0.5;
  double partial = 0.3;
  double wide = 0.5;
  bool hot = false;
  int hot_group = 2;
  int hot_rows = 2;
  // share of hot requests at the end of the group rather than its start
  double hot_end = 0.25;
  // share of str and tld reads with some lanes not enabled
  double lane_mask = 0.2;
  // hot requests spread over the hot group and the one above it
  bool hot_pair = false;
  double flip_rate = 0.0;
  double double_share = 0.3;
  bool flip_param = false;
  // chance per cycle that ev_ready drops, and the longest stretch it stays low
  double ev_hold = 0.0;
  int ev_hold_max = 0;
};

struct Expected {
  uint64_t earliest;
  uint64_t due;
  Request request;
  Outcome outcome;
};

// an accepted request waiting in its port's buffer
struct Buffered {
  Request request;
  uint64_t accepted;
  int unexcused = 0;
};

struct PendingEvent {
  Event event;
  uint64_t id;
  uint64_t ready_at_accept;  // cycles with ev_ready high before the request
};

// a write awaiting its acknowledgement
struct PendingWack {
  uint64_t accepted;
  uint64_t granted;
  bool merged;
  std::vector<uint32_t> dma_words;
  // events alike are interchangeable, so a write waits for a number of
  // takes of each kind: its unit's events, and every event
  std::vector<std::pair<uint64_t, uint64_t>> waits_for;
  std::vector<std::pair<uint64_t, uint64_t>> waits_all;
};

uint64_t key_of(const Event& event) {
  return (static_cast<uint64_t>(event.code) << 40) | (static_cast<uint64_t>(event.unit) << 32) | event.addr;
}

class Bench {
 public:
  Bench(int argc, char** argv, uint32_t seed) : model_(SPAD_DEPTH), rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    top_ = std::make_unique<Vsmn_spad_tb>(context_.get());
    top_->clk = 0;
    top_->rst_n = 0;
    clear_inputs();
    top_->eval();
  }

  ~Bench() { top_->final(); }

  void write_coverage() {
#if VM_COVERAGE
    context_->coveragep()->write("coverage.dat");
#endif
  }

  Vsmn_spad_tb* top() { return top_.get(); }
  spad_ref::Model& model() { return model_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  Traffic& traffic() { return traffic_; }
  uint64_t corrections_seen() const { return corr_seen_; }
  uint64_t handshakes() const { return handshakes_; }
  uint64_t flips() const { return flips_; }
  uint64_t events_seen() const { return events_seen_; }
  uint64_t events_held_cycles() const { return events_held_cycles_; }
  uint64_t wacks_seen() const { return wacks_seen_; }

  // scope of the macro that holds codeword bit 0..71 of a word
  std::string macro_of(uint32_t word_addr, int bit_index) const {
    std::string wrapper;
    if (spad_ref::is_param(word_addr)) {
      wrapper = "TOP.smn_spad_tb.u_dut.u_param_bank.u_ram";
    } else {
      int group = (word_addr >> 17) & 7;
      int lane = (word_addr >> 3) & 7;
      wrapper = "TOP.smn_spad_tb.u_dut.g_group[" + std::to_string(group) + "].g_bank[" +
                std::to_string(lane) + "].u_bank.u_ram";
    }
    return ram_hook::scope_of(wrapper, 0, bit_index / ram_hook::kSramBits);
  }

  static int row_of(uint32_t word_addr) {
    return spad_ref::is_param(word_addr) ? (word_addr >> 3) & 0x7ff : (word_addr >> 6) & 0x7ff;
  }

  void flip(uint32_t word_addr, int bit_index) {
    std::string name = macro_of(word_addr, bit_index);
    if (!ram_hook::flip_sram(name, row_of(word_addr), bit_index % ram_hook::kSramBits))
      fail("no macro scope " + name);
    ++flips_;
  }

  // raw 72-bit codeword, low 64 bits and check byte
  void peek(uint32_t word_addr, uint64_t* data, uint32_t* check) {
    uint64_t low = 0;
    uint64_t high = 0;
    if (!ram_hook::peek_sram(macro_of(word_addr, 0), row_of(word_addr), &low) ||
        !ram_hook::peek_sram(macro_of(word_addr, 71), row_of(word_addr), &high))
      fail("no macro scope for " + hex(word_addr));
    *data = (low & ((1ull << 39) - 1)) | (high << 39);
    *check = static_cast<uint32_t>((high >> 25) & 0xff);
  }

  void fill_all(int seed) {
    for (int group = 0; group < spad_ref::kGroups; ++group) {
      for (int lane = 0; lane < spad_ref::kLanes; ++lane) {
        uint32_t word = (group << 17) | (lane << 3);
        for (int col = 0; col < 2; ++col) {
          if (!ram_hook::fill_sram(macro_of(word, col * 39), seed++)) fail("fill failed");
        }
      }
    }
    for (int col = 0; col < 2; ++col) {
      if (!ram_hook::fill_sram(macro_of(1u << 20, col * 39), seed++)) fail("fill failed");
    }
  }

  void clear_inputs() {
    top_->str_req_valid = 0;
    top_->tld_req_valid = 0;
    top_->rqr_req_valid = 0;
    top_->rqw_req_valid = 0;
    top_->smx_req_valid = 0;
    top_->lnm_req_valid = 0;
    top_->dmar_req_valid = 0;
    top_->dmaw_req_valid = 0;
    top_->erw_req_valid = 0;
    top_->ev_ready = 1;
  }

  void drive(int port, const Request* request) {
    static const Request idle;
    const Request& value = request ? *request : idle;
    uint8_t valid = request ? 1 : 0;
    switch (port) {
      case spad_ref::kStr:
        top_->str_req_valid = valid;
        top_->str_req_addr = value.addr;
        top_->str_req_lanes = value.lanes & 0xf;
        break;
      case spad_ref::kTld:
        top_->tld_req_valid = valid;
        top_->tld_req_addr = value.addr;
        top_->tld_req_wide = value.wide;
        top_->tld_req_lanes = value.lanes;
        break;
      case spad_ref::kRqr:
        top_->rqr_req_valid = valid;
        top_->rqr_req_addr = value.addr;
        break;
      case spad_ref::kRqw:
        top_->rqw_req_valid = valid;
        top_->rqw_req_addr = value.addr;
        put_bytes(top_->rqw_req_wdata, value.data, 64);
        top_->rqw_req_wstrb = value.strobes;
        break;
      case spad_ref::kSmx:
        top_->smx_req_valid = valid;
        top_->smx_req_write = value.write;
        top_->smx_req_addr = value.addr;
        put_bytes(top_->smx_req_wdata, value.data, 32);
        top_->smx_req_wstrb = static_cast<uint32_t>(value.strobes);
        break;
      case spad_ref::kLnm:
        top_->lnm_req_valid = valid;
        top_->lnm_req_write = value.write;
        top_->lnm_req_addr = value.addr;
        put_bytes(top_->lnm_req_wdata, value.data, 64);
        top_->lnm_req_wstrb = value.strobes;
        break;
      case spad_ref::kDmar:
        top_->dmar_req_valid = valid;
        top_->dmar_req_addr = value.addr;
        break;
      case spad_ref::kDmaw:
        top_->dmaw_req_valid = valid;
        top_->dmaw_req_addr = value.addr;
        put_bytes(top_->dmaw_req_wdata, value.data, 32);
        break;
      default:
        top_->erw_req_valid = valid;
        top_->erw_req_addr = value.addr;
        break;
    }
  }

  bool ready(int port) const {
    switch (port) {
      case spad_ref::kStr: return top_->str_req_ready;
      case spad_ref::kTld: return top_->tld_req_ready;
      case spad_ref::kRqr: return top_->rqr_req_ready;
      case spad_ref::kRqw: return top_->rqw_req_ready;
      case spad_ref::kSmx: return top_->smx_req_ready;
      case spad_ref::kLnm: return top_->lnm_req_ready;
      case spad_ref::kDmar: return top_->dmar_req_ready;
      case spad_ref::kDmaw: return top_->dmaw_req_ready;
      default: return top_->erw_req_ready;
    }
  }

  bool wack(int port) const {
    switch (port) {
      case spad_ref::kRqw: return top_->rqw_wack;
      case spad_ref::kSmx: return top_->smx_wack;
      case spad_ref::kLnm: return top_->lnm_wack;
      case spad_ref::kDmaw: return top_->dmaw_wack;
      default: return false;
    }
  }

  // response of a read port, false for the write-only ports
  bool response(int port, uint8_t* bytes, bool* poison) const {
    switch (port) {
      case spad_ref::kStr:
        get_bytes(top_->str_rsp_data, bytes);
        *poison = top_->str_rsp_poison;
        return top_->str_rsp_valid;
      case spad_ref::kTld:
        get_bytes(top_->tld_rsp_data, bytes);
        *poison = top_->tld_rsp_poison;
        return top_->tld_rsp_valid;
      case spad_ref::kRqr:
        get_bytes(top_->rqr_rsp_data, bytes);
        *poison = top_->rqr_rsp_poison;
        return top_->rqr_rsp_valid;
      case spad_ref::kSmx:
        get_bytes(top_->smx_rsp_data, bytes);
        *poison = top_->smx_rsp_poison;
        return top_->smx_rsp_valid;
      case spad_ref::kLnm:
        get_bytes(top_->lnm_rsp_data, bytes);
        *poison = top_->lnm_rsp_poison;
        return top_->lnm_rsp_valid;
      case spad_ref::kDmar:
        get_bytes(top_->dmar_rsp_data, bytes);
        *poison = top_->dmar_rsp_poison;
        return top_->dmar_rsp_valid;
      default:
        return false;
    }
  }

  static int port_bytes(int port) {
    if (port == spad_ref::kErw) return 8;
    return (port == spad_ref::kTld || port == spad_ref::kRqw || port == spad_ref::kLnm) ? 64 : 32;
  }

  static bool can_write(int port) {
    return port == spad_ref::kRqw || port == spad_ref::kSmx || port == spad_ref::kLnm ||
           port == spad_ref::kDmaw || port == spad_ref::kErw;
  }

  static bool can_read(int port) {
    return port != spad_ref::kRqw && port != spad_ref::kDmaw && port != spad_ref::kErw;
  }

  static bool has_wack(int port) { return can_write(port) && port != spad_ref::kErw; }

  Request random_request(int port) {
    Request request;
    request.port = port;
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    if (port == spad_ref::kRqw || port == spad_ref::kDmaw || port == spad_ref::kErw) {
      request.write = true;
    } else if (port == spad_ref::kSmx || port == spad_ref::kLnm) {
      request.write = unit(rng_) < traffic_.write;
    }
    request.wide = port == spad_ref::kRqw || port == spad_ref::kLnm ||
                   (port == spad_ref::kTld && unit(rng_) < traffic_.wide);
    bool param = unit(rng_) < traffic_.param;
    if (param) {
      uint32_t word = traffic_.hot ? rng_() % 8 : rng_() % spad_ref::kParamWords;
      request.addr = (1u << 20) | (word << 3);
    } else {
      int lanes = port == spad_ref::kErw ? 1 : (request.wide ? 8 : 4);
      uint32_t group = traffic_.hot ? traffic_.hot_group : rng_() % spad_ref::kGroups;
      if (traffic_.hot && traffic_.hot_pair) group += rng_() % 2;
      uint32_t lane = rng_() % spad_ref::kLanes;
      // a window may wrap from the last row of a group into the next group,
      // but not past group 7
      bool wraps = lane + lanes > 8;
      uint32_t rows = static_cast<uint32_t>(SPAD_DEPTH) - ((wraps && group == spad_ref::kGroups - 1) ? 1 : 0);
      uint32_t row = traffic_.hot ? rng_() % traffic_.hot_rows : rng_() % rows;
      if (traffic_.hot && unit(rng_) < traffic_.hot_end) row = rows - 1 - rng_() % traffic_.hot_rows;
      request.addr = (group << 17) | (row << 6) | (lane << 3);
    }
    if ((port == spad_ref::kStr || port == spad_ref::kTld) && unit(rng_) < traffic_.lane_mask) {
      if (rng_() % 2) {
        request.lanes = static_cast<uint8_t>(rng_());
      } else {
        int count = request.wide ? 8 : 4;
        int first = rng_() % count;
        int last = first + rng_() % (count - first);
        request.lanes = static_cast<uint8_t>(((2u << last) - 1) & ~((1u << first) - 1));
      }
      if (!request.wide && !spad_ref::is_param(request.addr)) request.lanes &= 0x0f;
    }
    if (port == spad_ref::kErw) {
      request.strobes = 0xff;
    } else if (request.write) {
      for (int index = 0; index < 64; ++index) request.data[index] = static_cast<uint8_t>(rng_());
      int bytes = port_bytes(port);
      for (int slot = 0; slot < bytes / 8; ++slot) {
        uint64_t strobes = 0xff;
        if (port != spad_ref::kDmaw && unit(rng_) < traffic_.partial) {
          switch (rng_() % 4) {
            case 0: strobes = 0; break;
            case 1: strobes = 0x0f << (4 * (rng_() % 2)); break;
            default: strobes = rng_() & 0xff; break;
          }
        }
        request.strobes |= strobes << (8 * slot);
      }
    }
    return request;
  }

  // one clock cycle: drive, sample handshakes, clock, check outputs
  void step(bool generate = true) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    for (int port = 0; port < kNumPorts; ++port) {
      if (!active_[port] && generate && top_->rst_n && unit(rng_) < traffic_.start[port]) {
        // a tile read never meets a DMA write that is not yet acknowledged,
        // as the requesters keep to at the top level
        for (int attempt = 0; attempt < 4 && !active_[port]; ++attempt) {
          Request request = random_request(port);
          if (hazard(request)) continue;
          hold_port(port, request);
        }
      }
      drive(port, active_[port] ? &pending_[port] : nullptr);
    }
    drive_ev_ready();
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    take_event();

    // grants of the heads buffered in earlier cycles, then the handshakes
    for (int port = 0; port < kNumPorts; ++port) {
      bool head = (top_->grant >> port) & 1;
      if (!head) {
        for (Buffered& entry : buffered_[port]) {
          bool excused = cycle_ < event_quiet_until_ || !events_.empty() || !top_->rst_n;
          entry.unexcused = excused ? 0 : entry.unexcused + 1;
          if (entry.unexcused > kEntryBound)
            fail(std::string(kPortName[port]) + " request of cycle " + std::to_string(entry.accepted) +
                 " not granted in " + std::to_string(entry.unexcused) + " cycles");
        }
        continue;
      }
      if (!top_->rst_n) continue;
      if (buffered_[port].empty()) fail(std::string(kPortName[port]) + " granted with nothing buffered");
      grant(port);
    }

    for (int port = 0; port < kNumPorts; ++port) {
      bool granted = ready(port);
      // ready comes from a register, so it falls in the cycle after a reset
      // starts, and a handshake in the reset's first cycle is void
      bool settled = top_->rst_n || reset_last_;
      if (granted && settled && !top_->sweep_done) fail(std::string(kPortName[port]) + " ready before sweep_done");
      if (granted && settled && !top_->rst_n) fail(std::string(kPortName[port]) + " ready in reset");
      if (!active_[port]) continue;
      if (!top_->rst_n) continue;
      if (!granted) {
        if (top_->sweep_done && top_->rst_n) {
          ++waited_[port];
          max_wait_[port] = std::max(max_wait_[port], waited_[port]);
          // a port may be held back while events wait to be taken
          bool excused = cycle_ < event_quiet_until_ || !events_.empty();
          unexcused_[port] = excused ? 0 : unexcused_[port] + 1;
          if (unexcused_[port] > kArbBound)
            fail(std::string(kPortName[port]) + " waited " + std::to_string(unexcused_[port]) + " cycles");
        }
        continue;
      }
      accept(port);
    }

    reset_last_ = !top_->rst_n;

    // the writes granted in this cycle wait for the events known by its end
    for (int port = 0; port < kNumPorts; ++port) {
      if (wacks_[port].empty() || wacks_[port].back().granted != cycle_) continue;
      PendingWack& entry = wacks_[port].back();
      std::unordered_map<uint64_t, uint64_t> wanted;
      for (const auto& item : events_) ++wanted[key_of(item.event)];
      for (const auto& [key, count] : wanted) {
        std::pair<uint64_t, uint64_t> need{key, taken_count_[key] + count};
        if (((key >> 32) & 0xff) == spad_ref::unit_of(port)) entry.waits_for.push_back(need);
        entry.waits_all.push_back(need);
      }
    }

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
    if (context_->gotError()) fail("assertion failed at cycle " + std::to_string(cycle_));
    if (top_->rst_n && top_->idle && !events_.empty())
      fail("idle high with " + std::to_string(events_.size()) + " events still to be reported");
    for (int port = 0; port < kNumPorts; ++port) {
      if (top_->rst_n && top_->idle && !buffered_[port].empty())
        fail(std::string("idle high with a request of ") + kPortName[port] + " buffered");
    }
    check_outputs();
    if (traffic_.flip_rate > 0 && unit(rng_) < traffic_.flip_rate) random_flip();
  }

  // the handshake puts the request into its port's buffer
  void accept(int port) {
    ++handshakes_;
    if (first_grant_cycle_ == 0 && top_->sweep_done) first_grant_cycle_ = cycle_;
    buffered_[port].push_back({pending_[port], cycle_});
    active_[port] = false;
    accepted_[port] = true;
  }

  // the reference applies a request when its head is granted
  void grant(int port) {
    Buffered entry = buffered_[port].front();
    buffered_[port].pop_front();
    const Request& request = entry.request;
    granted_[port] = true;
    bool carried = false;
    std::vector<uint32_t> words = model_.words_of(request);
    for (uint32_t word : words) {
      last_touch_[word] = cycle_;
      recent_words_[recent_next_++ % recent_words_.size()] = word;
      carried = carried || (!spad_ref::is_param(word) && (word >> 17) != ((request.addr >> 17) & 7));
    }
    if (port == spad_ref::kTld) forget_words(tile_words_, words);
    if (carried) ++carried_;
    if (!request.write && request.lanes != 0xff) ++masked_;
    Outcome outcome = model_.apply(request);
    for (const Event& event : outcome.events)
      if (carried && (event.addr >> 17) != ((request.addr >> 17) & 7)) ++carry_events_;
    if (!request.write)
      expected_[port].push_back({entry.accepted + kReadLatency, cycle_ + kGrantToData, request, outcome});
    for (const Event& event : outcome.events) {
      events_.push_back({event, next_event_id_++, ready_cycles_});
      event_quiet_until_ = cycle_ + 64;
    }
    if (request.write && has_wack(port)) {
      PendingWack wack{entry.accepted, cycle_, outcome.merged, {}, {}, {}};
      if (port == spad_ref::kDmaw) wack.dma_words = words;
      wacks_[port].push_back(wack);
    }
    corr_expected_ += outcome.corrections;
    for (uint32_t word : outcome.corrected_words) recent_corr_[word] = cycle_;
  }

  // words of tile reads not yet granted and of DMA writes not yet
  // acknowledged
  static void note_words(std::unordered_map<uint32_t, int>& map, const std::vector<uint32_t>& words) {
    for (uint32_t word : words) ++map[word];
  }

  static void forget_words(std::unordered_map<uint32_t, int>& map, const std::vector<uint32_t>& words) {
    for (uint32_t word : words) {
      auto found = map.find(word);
      if (found != map.end() && --found->second == 0) map.erase(found);
    }
  }

  bool hazard(const Request& request) const {
    const std::unordered_map<uint32_t, int>* other = nullptr;
    if (request.port == spad_ref::kTld) other = &dma_words_;
    if (request.port == spad_ref::kDmaw) other = &tile_words_;
    if (!other) return false;
    for (uint32_t word : model_.words_of(request)) {
      if (other->count(word)) return true;
    }
    return false;
  }

  void check_outputs() {
    for (int port = 0; port < kNumPorts; ++port) {
      uint8_t bytes[64];
      bool poison = false;
      bool valid = response(port, bytes, &poison);
      auto& queue = expected_[port];
      if (!queue.empty() && queue.front().due < cycle_) fail(std::string(kPortName[port]) + " response missing");
      if (!valid) {
        continue;
      }
      if (!top_->rst_n) continue;
      if (queue.empty() || queue.front().due != cycle_)
        fail(std::string(kPortName[port]) + " unexpected response at cycle " + std::to_string(cycle_));
      const Expected& expect = queue.front();
      if (cycle_ < expect.earliest)
        fail(std::string(kPortName[port]) + " response less than " + std::to_string(kReadLatency) +
             " cycles after its handshake");
      latency_min_[port] = std::min<uint64_t>(latency_min_[port], cycle_ - (expect.earliest - kReadLatency));
      if (poison != expect.outcome.poison)
        fail(std::string(kPortName[port]) + " poison " + std::to_string(poison) + " for " +
             hex(expect.request.addr));
      for (int index = 0; index < port_bytes(port); ++index) {
        bool in_range = index < expect.outcome.bytes;
        if (in_range && expect.outcome.known[index] && bytes[index] != expect.outcome.data[index])
          fail(std::string(kPortName[port]) + " data byte " + std::to_string(index) + " of " +
               hex(expect.request.addr) + " is " + hex(bytes[index]) + ", expected " +
               hex(expect.outcome.data[index]));
        if (!in_range && bytes[index] != 0)
          fail(std::string(kPortName[port]) + " byte " + std::to_string(index) + " outside the request is not zero");
      }
      ++responses_;
      queue.pop_front();
    }

    check_wacks();

    if (top_->rst_n && top_->ecc_corr_inc) {
      corr_seen_ += top_->ecc_corr_inc;
      uint32_t addr = top_->ecc_corr_addr;
      auto found = recent_corr_.find(addr);
      bool recent = found != recent_corr_.end() && cycle_ - found->second < 40;
      if (!recent && !accept_scrub_correction(addr))
        fail("ecc_corr_addr " + hex(addr) + " names no corrected word");
    }
  }

  // ev_ready low for random stretches
  void drive_ev_ready() {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    if (hold_left_ > 0) {
      --hold_left_;
    } else if (traffic_.ev_hold > 0 && unit(rng_) < traffic_.ev_hold) {
      hold_left_ = 1 + static_cast<int>(rng_() % traffic_.ev_hold_max);
    }
    top_->ev_ready = hold_left_ == 0 && !events_stopped_;
    if (top_->ev_ready) ++ready_cycles_;
  }

  // keeps ev_ready low until released
  void stop_events(bool stopped) { events_stopped_ = stopped; }
  size_t events_due() const { return events_.size(); }

  // an event is taken in a cycle with ev_valid and ev_ready, and one that
  // waits stays as it is
  void take_event() {
    if (!top_->rst_n) {
      held_valid_ = false;
      return;
    }
    Event seen{static_cast<uint8_t>(top_->ev_code), static_cast<uint8_t>(top_->ev_unit),
               static_cast<uint32_t>(top_->ev_addr)};
    if (held_valid_) {
      if (!top_->ev_valid || seen.code != held_.code || seen.unit != held_.unit || seen.addr != held_.addr)
        fail("event changed before it was taken");
    }
    held_valid_ = top_->ev_valid && !top_->ev_ready;
    held_ = seen;
    if (top_->ev_valid && !top_->ev_ready) ++events_held_cycles_;
    if (!top_->ev_valid || !top_->ev_ready) return;
    ++events_seen_;
    if ((top_->ev_addr >> 21) != 0) fail("event address not zero-extended");
    // requests report in handshake order, lower ports first within a cycle,
    // and the words of one request in address order
    auto match = events_.begin();
    bool same = match != events_.end() && match->event.code == seen.code && match->event.unit == seen.unit &&
                match->event.addr == seen.addr;
    if (!same) {
      if (accept_scrub_event(seen)) return;
      if (match == events_.end())
        fail("unexpected event code " + hex(seen.code) + " unit " + std::to_string(seen.unit) + " addr " +
             hex(seen.addr));
      fail("event code " + hex(seen.code) + " unit " + std::to_string(seen.unit) + " addr " + hex(seen.addr) +
           " taken where code " + hex(match->event.code) + " unit " + std::to_string(match->event.unit) + " addr " +
           hex(match->event.addr) + " was due");
    } else {
      ++taken_count_[key_of(seen)];
      last_taken_[key_of(seen)] = cycle_;
      events_.erase(match);
      // writes held for their acknowledgements resume a few cycles later
      event_quiet_until_ = std::max(event_quiet_until_, cycle_ + 16);
    }
  }

  void check_event_deadlines() {
    for (const auto& item : events_) {
      if (ready_cycles_ - item.ready_at_accept > kEventDeadline)
        fail("event for " + hex(item.event.addr) + " never reported");
    }
  }

  // one pulse per accepted write, in order, after the events it waits for
  void check_wacks() {
    check_event_deadlines();
    if (!top_->rst_n) return;
    for (int port = 0; port < kNumPorts; ++port) {
      if (!has_wack(port)) continue;
      auto& queue = wacks_[port];
      if (wack(port)) {
        if (queue.empty()) fail(std::string(kPortName[port]) + "_wack with no write outstanding");
        const PendingWack& head = queue.front();
        if (cycle_ <= head.accepted) fail(std::string(kPortName[port]) + "_wack in the cycle of its handshake");
        if (cycle_ <= head.granted) fail(std::string(kPortName[port]) + "_wack before its write was granted");
        if (head.merged && cycle_ < head.granted + kGrantToData)
          fail(std::string(kPortName[port]) + "_wack of a read-modify-write before its read returned");
        for (const auto& [key, count] : head.waits_for) {
          if (taken_count_[key] < count)
            fail(std::string(kPortName[port]) + "_wack of the write accepted at cycle " +
                 std::to_string(head.accepted) + " before event " + hex(key) + " of its unit was taken");
        }
        ++wacks_seen_;
        forget_words(dma_words_, head.dma_words);
        queue.pop_front();
      }
      if (!queue.empty()) {
        const PendingWack& head = queue.front();
        uint64_t since = head.granted;
        bool waiting = false;
        for (const auto& [key, count] : head.waits_all) {
          if (taken_count_[key] < count) {
            waiting = true;
          } else {
            since = std::max(since, last_taken_[key]);
          }
        }
        if (!waiting && cycle_ > since + kWackDeadline)
          fail(std::string(kPortName[port]) + "_wack missing for the write accepted at cycle " +
               std::to_string(head.accepted));
      }
    }
  }

  // the scrub test overrides these two
  std::function<bool(const Event&)> scrub_event_filter;
  std::function<bool(uint32_t)> scrub_correction_filter;

  bool accept_scrub_event(const Event& seen) { return scrub_event_filter && scrub_event_filter(seen); }
  bool accept_scrub_correction(uint32_t addr) { return scrub_correction_filter && scrub_correction_filter(addr); }

  uint32_t random_word(bool param) {
    if (param) return (1u << 20) | ((static_cast<uint32_t>(rng_() % (traffic_.hot ? 8 : spad_ref::kParamWords))) << 3);
    uint32_t group = traffic_.hot ? traffic_.hot_group : rng_() % spad_ref::kGroups;
    uint32_t row = traffic_.hot ? rng_() % traffic_.hot_rows : rng_() % SPAD_DEPTH;
    if (traffic_.hot && rng_() % 4 == 0) row = SPAD_DEPTH - 1 - rng_() % traffic_.hot_rows;
    uint32_t lane = rng_() % spad_ref::kLanes;
    return (group << 17) | (row << 6) | (lane << 3);
  }

  bool quiet(uint32_t word) const {
    auto found = last_touch_.find(word);
    return found == last_touch_.end() || cycle_ - found->second > kQuietCycles;
  }

  // single or double error on a word no request is working on
  bool random_flip() {
    // half the errors go to words in use, so requests find them
    uint32_t word = random_word(traffic_.flip_param && rng_() % 4 == 0);
    if (recent_next_ > 0 && rng_() % 2 == 0) {
      uint32_t candidate = recent_words_[rng_() % std::min<size_t>(recent_next_, recent_words_.size())];
      if (!spad_ref::is_param(candidate) || traffic_.flip_param) word = candidate;
    }
    if (!quiet(word)) return false;
    int flips = model_.flips_of(word);
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    if (flips == 2) return false;
    int count = (flips == 0 && unit(rng_) < traffic_.double_share) ? 2 : 1;
    for (int index = 0; index < count; ++index) {
      int bit_index = rng_() % spad_ref::kCodeBits;
      if (!model_.add_flip(word, bit_index)) continue;
      flip(word, bit_index);
    }
    return true;
  }

  void set_reset(bool asserted) { top_->rst_n = asserted ? 0 : 1; }

  // drop what a reset throws away
  void forget_in_flight() {
    for (auto& queue : expected_) queue.clear();
    for (auto& queue : wacks_) queue.clear();
    for (auto& queue : buffered_) queue.clear();
    tile_words_.clear();
    dma_words_.clear();
    events_.clear();
    held_valid_ = false;
    for (int port = 0; port < kNumPorts; ++port) active_[port] = false;
    model_.clear();
    last_touch_.clear();
    recent_corr_.clear();
    recent_next_ = 0;
    corr_expected_ = corr_seen_;
    first_grant_cycle_ = 0;
  }

  void idle(int cycles) {
    for (int index = 0; index < cycles; ++index) step(false);
  }

  void hold_port(int port, const Request& request) {
    pending_[port] = request;
    active_[port] = true;
    waited_[port] = 0;
    unexcused_[port] = 0;
    if (port == spad_ref::kTld) note_words(tile_words_, model_.words_of(request));
    if (port == spad_ref::kDmaw) note_words(dma_words_, model_.words_of(request));
  }

  bool port_busy(int port) const { return active_[port]; }

  bool take_accepted(int port) {
    bool value = accepted_[port];
    accepted_[port] = false;
    return value;
  }

  bool take_granted(int port) {
    bool value = granted_[port];
    granted_[port] = false;
    return value;
  }

  uint64_t latency_min(int port) const { return latency_min_[port]; }
  size_t buffered(int port) const { return buffered_[port].size(); }

  uint64_t first_grant_cycle() const { return first_grant_cycle_; }
  uint64_t carried() const { return carried_; }
  uint64_t carry_events() const { return carry_events_; }
  uint64_t masked() const { return masked_; }

  void expect_corrections(uint64_t count) { corr_expected_ += count; }

  void drain() {
    for (int guard = 0; guard < 2000; ++guard) {
      bool busy = false;
      for (int port = 0; port < kNumPorts; ++port)
        busy = busy || active_[port] || !buffered_[port].empty() || !expected_[port].empty() ||
               !wacks_[port].empty();
      if (!busy && events_.empty()) break;
      step(false);
    }
    idle(32);
    for (int port = 0; port < kNumPorts; ++port) {
      if (active_[port]) fail(std::string(kPortName[port]) + " request never accepted");
      if (!buffered_[port].empty()) fail(std::string(kPortName[port]) + " request never granted");
      if (!expected_[port].empty()) fail(std::string(kPortName[port]) + " responses missing at the end");
      if (!wacks_[port].empty()) fail(std::string(kPortName[port]) + "_wack missing at the end");
    }
    if (!top_->idle && !scrub_event_filter) fail("idle low with nothing outstanding");
    if (!events_.empty()) fail("events missing at the end");
    if (corr_seen_ != corr_expected_)
      fail("ecc_corr_inc counted " + std::to_string(corr_seen_) + ", expected " + std::to_string(corr_expected_));
  }

  // requests given here wait through the reset and the sweep
  void reset_and_sweep(int reset_cycles, const std::vector<Request>& waiting = {}) {
    set_reset(true);
    forget_in_flight();
    for (const Request& request : waiting) hold_port(request.port, request);
    for (int index = 0; index < reset_cycles; ++index) step(false);
    set_reset(false);
    uint64_t start = cycle_;
    while (!top_->sweep_done) {
      step(false);
      if (cycle_ - start > kSweepCycles + 8) fail("sweep_done did not rise");
    }
    if (cycle_ - start < kSweepCycles) fail("sweep_done rose after " + std::to_string(cycle_ - start) + " cycles");
  }

  // let every request finish, so words can be changed behind the design
  void quiesce() {
    for (int guard = 0; guard < 5000; ++guard) {
      bool busy = false;
      for (int port = 0; port < kNumPorts; ++port) busy = busy || active_[port] || !buffered_[port].empty();
      if (!busy) break;
      step(false);
    }
    idle(8);
  }

  int max_wait(int port) const { return max_wait_[port]; }
  uint64_t responses() const { return responses_; }
  uint64_t corrections_expected() const { return corr_expected_; }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vsmn_spad_tb> top_;
  spad_ref::Model model_;
  std::mt19937_64 rng_;
  Traffic traffic_;
  uint64_t cycle_ = 0;
  Request pending_[kNumPorts];
  bool active_[kNumPorts] = {};
  bool accepted_[kNumPorts] = {};
  bool granted_[kNumPorts] = {};
  bool reset_last_ = false;
  uint64_t latency_min_[kNumPorts] = {~0ull, ~0ull, ~0ull, ~0ull, ~0ull, ~0ull, ~0ull, ~0ull, ~0ull};
  std::deque<Buffered> buffered_[kNumPorts];
  std::unordered_map<uint32_t, int> tile_words_;
  std::unordered_map<uint32_t, int> dma_words_;
  int waited_[kNumPorts] = {};
  int unexcused_[kNumPorts] = {};
  int max_wait_[kNumPorts] = {};
  std::deque<Expected> expected_[kNumPorts];
  std::deque<PendingWack> wacks_[kNumPorts];
  std::vector<PendingEvent> events_;
  std::unordered_map<uint64_t, uint64_t> taken_count_;
  std::unordered_map<uint64_t, uint64_t> last_taken_;
  uint64_t next_event_id_ = 0;
  uint64_t ready_cycles_ = 0;
  uint64_t events_held_cycles_ = 0;
  uint64_t wacks_seen_ = 0;
  int hold_left_ = 0;
  bool events_stopped_ = false;
  bool held_valid_ = false;
  Event held_;
  std::unordered_map<uint32_t, uint64_t> last_touch_;
  std::unordered_map<uint32_t, uint64_t> recent_corr_;
  uint64_t corr_expected_ = 0;
  uint64_t corr_seen_ = 0;
  uint64_t handshakes_ = 0;
  uint64_t responses_ = 0;
  uint64_t flips_ = 0;
  uint64_t events_seen_ = 0;
  uint64_t event_quiet_until_ = 0;
  uint64_t first_grant_cycle_ = 0;
  uint64_t carried_ = 0;
  uint64_t carry_events_ = 0;
  uint64_t masked_ = 0;
  std::vector<uint32_t> recent_words_ = std::vector<uint32_t>(256, 0);
  size_t recent_next_ = 0;
};

void set_all(Traffic& traffic, double rate) {
  for (double& start : traffic.start) start = rate;
}

void report(Bench& bench) {
  std::printf("cycles %llu handshakes %llu responses %llu flips %llu events %llu corrections %llu\n",
              static_cast<unsigned long long>(bench.cycle()), static_cast<unsigned long long>(bench.handshakes()),
              static_cast<unsigned long long>(bench.responses()), static_cast<unsigned long long>(bench.flips()),
              static_cast<unsigned long long>(bench.events_seen()),
              static_cast<unsigned long long>(bench.corrections_seen()));
  std::printf("write acknowledgements %llu, cycles an event waited for ev_ready %llu\n",
              static_cast<unsigned long long>(bench.wacks_seen()),
              static_cast<unsigned long long>(bench.events_held_cycles()));
  std::printf("longest wait:");
  for (int port = 0; port < kNumPorts; ++port) std::printf(" %s %d", kPortName[port], bench.max_wait(port));
  std::printf("\n");
}

// random traffic from every port, errors injected on the groups
void test_random(Bench& bench, uint64_t cycles) {
  bench.reset_and_sweep(4);
  Traffic& traffic = bench.traffic();
  uint64_t phase_length = cycles / 4;
  for (int phase = 0; phase < 4; ++phase) {
    set_all(traffic, 0.15 + 0.25 * phase);
    traffic.hot = phase == 3;
    traffic.param = phase == 1 ? 0.3 : 0.05;
    traffic.partial = 0.2 + 0.2 * (phase % 2);
    traffic.flip_rate = 0.05;
    for (uint64_t index = 0; index < phase_length; ++index) bench.step();
  }
  traffic.flip_rate = 0;
  bench.drain();
  if (bench.flips() == 0 || bench.events_seen() == 0 || bench.corrections_seen() == 0)
    fail("no error was injected or seen");
}

// every port asks every cycle for a handful of words in one group
void test_contention(Bench& bench, uint64_t cycles) {
  bench.reset_and_sweep(3);
  Traffic& traffic = bench.traffic();
  set_all(traffic, 1.0);
  traffic.hot = true;
  traffic.hot_rows = 2;
  traffic.param = 0.1;
  traffic.partial = 0.5;
  traffic.flip_rate = 0.02;
  for (uint64_t index = 0; index < cycles; ++index) {
    traffic.hot_group = 2 + static_cast<int>((index / 5000) % 6);
    bench.step();
  }
  traffic.flip_rate = 0;
  bench.drain();
  for (int port = 0; port < kNumPorts; ++port) {
    if (bench.max_wait(port) == 0) fail(std::string(kPortName[port]) + " never waited under contention");
  }
}

// read every word of every bank and of the parameter store
void read_everything(Bench& bench) {
  const int readers[] = {spad_ref::kTld, spad_ref::kStr, spad_ref::kRqr, spad_ref::kDmar};
  std::deque<uint32_t> rows;
  for (uint32_t group = 0; group < spad_ref::kGroups; ++group) {
    for (uint32_t row = 0; row < static_cast<uint32_t>(SPAD_DEPTH); ++row) rows.push_back((group << 17) | (row << 6));
  }
  uint32_t next_param = 0;
  std::deque<Request> followup[kNumPorts];
  while (!rows.empty() || next_param < spad_ref::kParamWords) {
    for (int port : readers) {
      if (bench.port_busy(port)) continue;
      Request request;
      request.port = port;
      if (!followup[port].empty()) {
        request = followup[port].front();
        followup[port].pop_front();
      } else if (port == spad_ref::kDmar) {
        if (next_param >= spad_ref::kParamWords) continue;
        request.addr = (1u << 20) | (next_param++ << 3);
      } else {
        if (rows.empty()) continue;
        request.addr = rows.front();
        rows.pop_front();
        request.wide = port == spad_ref::kTld;
        if (!request.wide) {
          Request second = request;
          second.addr |= 4u << 3;
          followup[port].push_back(second);
        }
      }
      bench.hold_port(port, request);
    }
    bench.step(false);
  }
  for (int guard = 0; guard < 4; ++guard) {
    for (int port : readers) {
      if (!bench.port_busy(port) && !followup[port].empty()) {
        bench.hold_port(port, followup[port].front());
        followup[port].pop_front();
      }
    }
    bench.step(false);
  }
  bench.drain();
}

// sweep from random contents, with requests waiting through it
void test_sweep(Bench& bench) {
  bench.set_reset(true);
  bench.idle(2);
  bench.fill_all(static_cast<int>(bench.rng()() & 0x7fffffff));
  Request early;
  early.port = spad_ref::kStr;
  early.addr = (3u << 17) | (5u << 6) | (2u << 3);
  Request early_write;
  early_write.port = spad_ref::kDmaw;
  early_write.write = true;
  early_write.addr = (4u << 17) | (7u << 6);
  early_write.strobes = 0xffffffffull;
  for (int index = 0; index < 32; ++index) early_write.data[index] = static_cast<uint8_t>(index + 1);
  bench.reset_and_sweep(3, {early, early_write});
  uint64_t done_cycle = bench.cycle();
  bench.step(false);
  if (bench.first_grant_cycle() != done_cycle)
    fail("no request accepted in the first cycle after sweep_done");
  if (!bench.take_accepted(spad_ref::kStr) || !bench.take_accepted(spad_ref::kDmaw))
    fail("waiting requests not accepted in the first cycle after sweep_done");
  bench.drain();
  read_everything(bench);
  if (bench.events_seen() != 0 || bench.corrections_seen() != 0) fail("swept contents report errors");
}

// engine reset in the middle of traffic, several times
void test_reset(Bench& bench, uint64_t cycles) {
  bench.reset_and_sweep(2);
  Traffic& traffic = bench.traffic();
  for (int round = 0; round < 4; ++round) {
    set_all(traffic, 0.5);
    traffic.flip_rate = 0.05;
    traffic.partial = 0.4;
    uint64_t run = cycles / 4 + bench.rng()() % 500;
    for (uint64_t index = 0; index < run; ++index) bench.step();
    traffic.flip_rate = 0;
    // requests stay valid through reset and sweep
    bench.set_reset(true);
    bench.forget_in_flight();
    int length = 1 + static_cast<int>(bench.rng()() % 4);
    for (int index = 0; index < length; ++index) bench.step(false);
    Request probe;
    probe.port = spad_ref::kSmx;
    probe.addr = (static_cast<uint32_t>(2 + round) << 17) | (3u << 6) | (6u << 3);
    bench.hold_port(spad_ref::kSmx, probe);
    bench.set_reset(false);
    while (!bench.top()->sweep_done) bench.step(false);
    uint64_t done_cycle = bench.cycle();
    bench.step(false);
    if (bench.first_grant_cycle() != done_cycle || !bench.take_accepted(spad_ref::kSmx))
      fail("probe not accepted in the first cycle after the sweep");
    bench.drain();
  }
  read_everything(bench);
}

}  // namespace

void test_scrub(Bench& bench);
void test_events(Bench& bench, uint64_t cycles);
void test_words(Bench& bench);
void test_erw(Bench& bench);
void test_stream(Bench& bench);
void test_carry(Bench& bench, uint64_t cycles);
void test_rate(Bench& bench);

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  std::string test = "spad_random";
  for (int index = 1; index < argc; ++index) {
    std::string arg = argv[index];
    if (arg.rfind("+seed=", 0) == 0) seed = static_cast<uint32_t>(std::stoul(arg.substr(6)));
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
  }
  g_test = test;
  Bench bench(argc, argv, seed * 2654435761u + 12345u);
  std::printf("test %s seed %u depth %d\n", test.c_str(), seed, SPAD_DEPTH);

  std::string kind = test;
  size_t suffix = kind.find("_d256");
  if (suffix != std::string::npos) kind = kind.substr(0, suffix);
  if (kind == "spad_random") {
    test_random(bench, 120000);
  } else if (kind == "spad_contention") {
    test_contention(bench, 60000);
  } else if (kind == "spad_sweep") {
    test_sweep(bench);
  } else if (kind == "spad_reset") {
    test_reset(bench, 40000);
  } else if (kind == "spad_scrub") {
    test_scrub(bench);
  } else if (kind == "spad_events") {
    test_events(bench, 60000);
  } else if (kind == "spad_words") {
    test_words(bench);
  } else if (kind == "spad_erw") {
    test_erw(bench);
  } else if (kind == "spad_stream") {
    test_stream(bench);
  } else if (kind == "spad_rate") {
    test_rate(bench);
  } else if (kind == "spad_carry") {
    test_carry(bench, 60000);
  } else {
    fail("unknown test");
  }
  report(bench);
  bench.write_coverage();
  std::printf("PASS %s\n", test.c_str());
  return 0;
}

namespace {

constexpr int kScrubCheckWait = 1;
constexpr int kScrubFix = 2;
constexpr int kScrubFixWait = 3;

uint32_t param_word(uint32_t index) { return (1u << 20) | (index << 3); }

}  // namespace

// scrubber: corrections, logged double-bit errors, and races with writes
void test_scrub(Bench& bench) {
  bench.reset_and_sweep(3);
  auto& rng = bench.rng();
  auto& model = bench.model();

  // plant single and double errors in the parameter store
  std::set<uint32_t> singles;
  std::set<uint32_t> doubles;
  std::unordered_map<uint32_t, std::pair<uint64_t, uint32_t>> golden;
  while (singles.size() + doubles.size() < 48) {
    uint32_t word = param_word(rng() % spad_ref::kParamWords);
    if (singles.count(word) || doubles.count(word)) continue;
    uint64_t data = 0;
    uint32_t check = 0;
    bench.peek(word, &data, &check);
    if (data != 0 || check != 0) fail("swept word " + hex(word) + " is not zero");
    golden[word] = {data, check};
    int first = rng() % spad_ref::kCodeBits;
    model.add_flip(word, first);
    bench.flip(word, first);
    if (doubles.size() < 16) {
      int second = (first + 1 + rng() % (spad_ref::kCodeBits - 1)) % spad_ref::kCodeBits;
      model.add_flip(word, second);
      bench.flip(word, second);
      doubles.insert(word);
    } else {
      singles.insert(word);
    }
  }

  std::unordered_map<uint32_t, int> scrub_events;
  std::set<uint32_t> fixed;
  bench.scrub_event_filter = [&](const Event& seen) {
    if (seen.code != spad_ref::kEvScrubDouble || seen.unit != spad_ref::kUnitScrubber) return false;
    if (!doubles.count(seen.addr) || model.flips_of(seen.addr) != 2) return false;
    ++scrub_events[seen.addr];
    return true;
  };
  uint32_t race_fixed = 0;
  bench.scrub_correction_filter = [&](uint32_t addr) {
    if (race_fixed != 0 && addr == race_fixed) {
      race_fixed = 0;
      return true;
    }
    if (!singles.count(addr) || fixed.count(addr)) return false;
    fixed.insert(addr);
    return true;
  };

  // two passes with no traffic
  bench.expect_corrections(singles.size());
  uint64_t start = bench.cycle();
  while (fixed.size() < singles.size() || scrub_events.size() < doubles.size()) {
    bench.step(false);
    if (bench.cycle() - start > 60000) fail("scrubber did not visit every planted error");
  }
  bench.idle(16);
  if (bench.corrections_seen() != singles.size())
    fail("scrub counted " + std::to_string(bench.corrections_seen()) + " corrections for " +
         std::to_string(singles.size()) + " single-bit errors");
  for (uint32_t word : singles) {
    uint64_t data = 0;
    uint32_t check = 0;
    bench.peek(word, &data, &check);
    if (data != golden[word].first || check != golden[word].second) fail("scrub left " + hex(word) + " uncorrected");
    model.clear_flips(word);
  }
  for (uint32_t word : doubles) {
    uint64_t data = 0;
    uint32_t check = 0;
    bench.peek(word, &data, &check);
    if (data == golden[word].first && check == golden[word].second) fail("scrub rewrote double-bit word " + hex(word));
  }
  std::printf("scrub pass: %zu corrected, %zu double-bit words logged in %llu cycles\n", fixed.size(),
              scrub_events.size(), static_cast<unsigned long long>(bench.cycle() - start));

  // functional reads of the double-bit words fault for the reader
  const int readers[] = {spad_ref::kRqr, spad_ref::kSmx, spad_ref::kLnm, spad_ref::kDmar, spad_ref::kStr};
  int turn = 0;
  for (uint32_t word : doubles) {
    int port = readers[turn++ % 5];
    while (bench.port_busy(port)) bench.step(false);
    Request request;
    request.port = port;
    request.addr = word;
    bench.hold_port(port, request);
    bench.step(false);
  }
  bench.drain();

  // then every double-bit word is rewritten, whole or in part
  turn = 0;
  for (uint32_t word : doubles) {
    int port = (turn++ % 2) ? spad_ref::kDmaw : spad_ref::kSmx;
    while (bench.port_busy(port)) bench.step(false);
    Request request;
    request.port = port;
    request.write = true;
    request.addr = word;
    for (int index = 0; index < 32; ++index) request.data[index] = static_cast<uint8_t>(rng());
    request.strobes = port == spad_ref::kDmaw ? 0xffffffffull : 0x3c;
    bench.hold_port(port, request);
    bench.step(false);
  }
  bench.drain();

  // a write that lands between the scrubber's check and its fix
  int races = 0;
  for (int trial = 0; trial < 24; ++trial) {
    uint32_t target_index = (bench.top()->scrub_word + 4) % spad_ref::kParamWords;
    uint32_t target = param_word(target_index);
    uint64_t corrections_before = bench.corrections_seen();
    int bit_index = rng() % spad_ref::kCodeBits;
    model.add_flip(target, bit_index);
    bench.flip(target, bit_index);
    int wanted = (trial % 2) ? kScrubFix : kScrubCheckWait;
    uint64_t wait_start = bench.cycle();
    while (!(bench.top()->scrub_word == target_index && bench.top()->scrub_state == wanted)) {
      bench.step(false);
      if (bench.cycle() - wait_start > 2000) fail("scrubber never reached " + hex(target));
    }
    Request request;
    request.port = (trial % 4 < 2) ? spad_ref::kDmaw : spad_ref::kLnm;
    request.write = true;
    request.addr = target;
    for (int index = 0; index < 32; ++index) request.data[index] = static_cast<uint8_t>(rng());
    request.strobes = request.port == spad_ref::kDmaw ? 0xffffffffull : 0xf0;
    bench.hold_port(request.port, request);
    Request blocker;
    blocker.port = spad_ref::kRqr;
    blocker.addr = param_word((target_index + 100) % spad_ref::kParamWords);
    bench.hold_port(spad_ref::kRqr, blocker);
    // The scrubber may take the store while the write is on its way to the
    // head of its buffer. Its fix then corrects the word before the write
    // reaches it.
    bool fix_first = false;
    bench.take_granted(request.port);
    auto step_watched = [&]() {
      int state = bench.top()->scrub_state;
      bench.step(false);
      bool waiting = bench.port_busy(request.port) || bench.buffered(request.port) != 0;
      if (state == kScrubFix && bench.top()->scrub_state == kScrubFixWait && waiting && !fix_first) {
        fix_first = true;
        model.clear_flips(target);
        bench.expect_corrections(1);
        race_fixed = target;
      }
    };
    step_watched();
    if (!bench.take_accepted(request.port)) step_watched();
    if (bench.top()->scrub_word == target_index) ++races;
    for (int guard = 0; guard < 64 && !bench.take_granted(request.port); ++guard) step_watched();
    bench.drain();
    Request check;
    check.port = spad_ref::kDmar;
    check.addr = target;
    bench.hold_port(spad_ref::kDmar, check);
    bench.drain();
    uint64_t counted = bench.corrections_seen() - corrections_before;
    uint64_t allowed = (request.port == spad_ref::kLnm || fix_first) ? 1 : 0;
    if (counted != allowed)
      fail("race on " + hex(target) + " counted " + std::to_string(counted) + " corrections, expected " +
           std::to_string(allowed));
  }
  if (races < 20) fail("only " + std::to_string(races) + " writes raced the scrubber");
  std::printf("scrub races: %d\n", races);

  // a second error that arrives between the check and the fix stays visible
  for (int trial = 0; trial < 8; ++trial) {
    uint32_t target_index = (bench.top()->scrub_word + 4) % spad_ref::kParamWords;
    uint32_t target = param_word(target_index);
    int first = rng() % spad_ref::kCodeBits;
    model.add_flip(target, first);
    bench.flip(target, first);
    uint64_t wait_start = bench.cycle();
    while (!(bench.top()->scrub_word == target_index && bench.top()->scrub_state == kScrubFix)) {
      bench.step(false);
      if (bench.cycle() - wait_start > 2000) fail("scrubber never reached " + hex(target));
    }
    Request blocker;
    blocker.port = spad_ref::kRqr;
    blocker.addr = param_word((target_index + 100) % spad_ref::kParamWords);
    bench.hold_port(spad_ref::kRqr, blocker);
    bench.step(false);
    int second = (first + 1 + rng() % (spad_ref::kCodeBits - 1)) % spad_ref::kCodeBits;
    model.add_flip(target, second);
    bench.flip(target, second);
    doubles.insert(target);
    bench.drain();
    Request check;
    check.port = spad_ref::kDmar;
    check.addr = target;
    bench.hold_port(spad_ref::kDmar, check);
    bench.drain();
    Request repair;
    repair.port = spad_ref::kDmaw;
    repair.write = true;
    repair.addr = target;
    repair.strobes = 0xffffffffull;
    bench.hold_port(spad_ref::kDmaw, repair);
    bench.drain();
  }
}

namespace {

uint32_t hot_word(Bench& bench, int group, int rows) {
  auto& rng = bench.rng();
  uint32_t row = rng() % rows;
  if (rng() % 2) row = SPAD_DEPTH - 1 - row;
  return (static_cast<uint32_t>(group) << 17) | (row << 6) | ((rng() % spad_ref::kLanes) << 3);
}

void plant(Bench& bench, uint32_t word, int count) {
  auto& rng = bench.rng();
  for (int index = 0; index < count; ++index) {
    int bit_index = rng() % spad_ref::kCodeBits;
    if (bench.model().add_flip(word, bit_index)) bench.flip(word, bit_index);
  }
}

}  // namespace

// every port reads and writes a few rows full of double-bit errors while
// ev_ready drops for long stretches; every event must be taken exactly once
void test_events(Bench& bench, uint64_t cycles) {
  bench.reset_and_sweep(3);
  Traffic& traffic = bench.traffic();
  set_all(traffic, 1.0);
  traffic.start[spad_ref::kRqw] = 0.1;
  traffic.start[spad_ref::kDmaw] = 0.05;
  traffic.start[spad_ref::kErw] = 0.02;
  traffic.write = 0.15;
  traffic.partial = 0.7;
  traffic.hot = true;
  traffic.hot_rows = 3;
  traffic.param = 0.05;
  traffic.ev_hold = 0.01;
  traffic.ev_hold_max = 300;
  int most = 0;
  uint64_t end = bench.cycle() + cycles;
  int round = 0;
  while (bench.cycle() < end) {
    traffic.hot_group = 2 + (round++ / 8) % 6;
    bench.quiesce();
    for (int index = 0; index < 24; ++index) {
      uint32_t word = hot_word(bench, traffic.hot_group, traffic.hot_rows);
      if (bench.model().flips_of(word) == 0) plant(bench, word, 2);
    }
    for (int index = 0; index < 400; ++index) {
      bench.step();
      most = std::max(most, static_cast<int>(bench.top()->evq_most));
    }
  }
  traffic.ev_hold = 0;
  bench.drain();
  std::printf("fullest event queue %d\n", most);
  if (most < 6) fail("no event queue came close to full");
  if (bench.events_seen() < 2000) fail("only " + std::to_string(bench.events_seen()) + " events");
  if (bench.events_held_cycles() < 5000) fail("ev_ready was rarely low while an event waited");
}

// rewrites by the error manager's port clear single and double errors
void test_erw(Bench& bench) {
  bench.reset_and_sweep(3);
  auto& rng = bench.rng();
  std::vector<uint32_t> words;
  while (words.size() < 96) {
    uint32_t word;
    if (words.size() % 4 == 3) {
      word = (1u << 20) | ((rng() % spad_ref::kParamWords) << 3);
    } else {
      word = (static_cast<uint32_t>(2 + rng() % 6) << 17) | ((rng() % SPAD_DEPTH) << 6) |
             ((rng() % spad_ref::kLanes) << 3);
    }
    if (std::find(words.begin(), words.end(), word) != words.end()) continue;
    words.push_back(word);
  }

  // data in every word, then one or two flipped bits
  for (uint32_t word : words) {
    Request write;
    write.port = spad_ref::kDmaw;
    write.write = true;
    write.addr = word & ~0x1fu;
    if (spad_ref::is_param(word)) write.addr = word;
    for (int index = 0; index < 32; ++index) write.data[index] = static_cast<uint8_t>(rng() | 1);
    write.strobes = 0xffffffffull;
    while (bench.port_busy(spad_ref::kDmaw)) bench.step(false);
    bench.hold_port(spad_ref::kDmaw, write);
  }
  bench.drain();
  for (size_t index = 0; index < words.size(); ++index) plant(bench, words[index], 1 + static_cast<int>(index % 2));

  // the scrubber may reach a planted parameter word before its rewrite
  auto planted = [&](uint32_t addr) {
    return spad_ref::is_param(addr) && std::find(words.begin(), words.end(), addr) != words.end();
  };
  bench.scrub_event_filter = [&](const Event& seen) {
    return seen.code == spad_ref::kEvScrubDouble && planted(seen.addr) && bench.model().flips_of(seen.addr) == 2;
  };
  bench.scrub_correction_filter = [&](uint32_t addr) {
    if (!planted(addr) || bench.model().flips_of(addr) != 1) return false;
    bench.expect_corrections(1);
    return true;
  };

  // rewrite them, some while reads of the same row are waiting
  for (uint32_t word : words) {
    Request rewrite;
    rewrite.port = spad_ref::kErw;
    rewrite.write = true;
    rewrite.addr = word;
    rewrite.strobes = 0xff;
    while (bench.port_busy(spad_ref::kErw)) bench.step(false);
    bench.hold_port(spad_ref::kErw, rewrite);
    bench.step(false);
  }
  bench.drain();
  bench.scrub_event_filter = nullptr;
  bench.scrub_correction_filter = nullptr;
  uint64_t events_before = bench.events_seen();
  uint64_t corrections_before = bench.corrections_seen();
  for (uint32_t word : words) {
    uint64_t data = 0;
    uint32_t check = 0;
    bench.peek(word, &data, &check);
    if (data != 0 || check != 0)
      fail("rewritten word " + hex(word) + " holds " + hex(data) + " check " + hex(check));
    Request read;
    read.port = spad_ref::kDmar;
    read.addr = spad_ref::is_param(word) ? word : word & ~0x1fu;
    while (bench.port_busy(spad_ref::kDmar)) bench.step(false);
    bench.hold_port(spad_ref::kDmar, read);
    bench.step(false);
  }
  bench.drain();
  if (bench.events_seen() != events_before || bench.corrections_seen() != corrections_before)
    fail("rewritten words still report errors");
}

namespace {

// requests of one port at a fixed stride from a start address
struct Stream {
  int port;
  uint32_t addr;
  uint32_t stride;
  int count;
  bool write;
  bool wide;
  uint64_t strobes;
  uint32_t other = 0;  // when set, every second request goes here instead
  int sent = 0;
  uint64_t first = 0;
  uint64_t last = 0;
  int granted = 0;
  uint64_t first_grant = 0;
  uint64_t last_grant = 0;
};

// runs the streams together, one request a cycle per port as long as the
// scratchpad takes them, and returns the cycles from the first handshake
// to the last of each stream
void run_streams(Bench& bench, std::vector<Stream>& streams) {
  auto& rng = bench.rng();
  uint64_t start = bench.cycle();
  for (;;) {
    bool busy = false;
    for (Stream& stream : streams) {
      if (bench.take_accepted(stream.port)) {
        if (stream.first == 0) stream.first = bench.cycle() - 1;
        stream.last = bench.cycle() - 1;
      }
      if (bench.take_granted(stream.port)) {
        if (stream.granted++ == 0) stream.first_grant = bench.cycle() - 1;
        stream.last_grant = bench.cycle() - 1;
      }
      if (!bench.port_busy(stream.port) && stream.sent < stream.count) {
        Request request;
        request.port = stream.port;
        request.write = stream.write;
        request.wide = stream.wide;
        if (stream.other) {
          uint32_t step = stream.stride * static_cast<uint32_t>(stream.sent / 2);
          request.addr = (stream.sent % 2 ? stream.other : stream.addr) + step;
          ++stream.sent;
        } else {
          request.addr = stream.addr + stream.stride * static_cast<uint32_t>(stream.sent++);
        }
        if (request.write) {
          for (int index = 0; index < 64; ++index) request.data[index] = static_cast<uint8_t>(rng());
          request.strobes = stream.strobes;
        }
        bench.hold_port(stream.port, request);
      }
      busy = busy || stream.sent < stream.count || bench.port_busy(stream.port) ||
             bench.buffered(stream.port) != 0;
    }
    if (!busy) break;
    bench.step(false);
    if (bench.cycle() - start > 100000) fail("streams did not finish");
  }
  for (Stream& stream : streams) {
    if (bench.take_granted(stream.port)) {
      if (stream.granted++ == 0) stream.first_grant = bench.cycle() - 1;
      stream.last_grant = bench.cycle() - 1;
    }
  }
  bench.drain();
}

// one handshake and one grant a cycle
void expect_full_rate(const Stream& stream, const char* what) {
  uint64_t span = stream.last - stream.first + 1;
  uint64_t grant_span = stream.last_grant - stream.first_grant + 1;
  std::printf("%-44s %d requests: handshakes in %llu cycles, grants in %llu cycles\n", what, stream.count,
              static_cast<unsigned long long>(span), static_cast<unsigned long long>(grant_span));
  if (stream.granted != stream.count)
    fail(std::string(what) + ": " + std::to_string(stream.granted) + " grants for " + std::to_string(stream.count) +
         " requests");
  if (span != static_cast<uint64_t>(stream.count))
    fail(std::string(what) + ": " + std::to_string(stream.count) + " handshakes took " + std::to_string(span) +
         " cycles");
  if (grant_span != static_cast<uint64_t>(stream.count))
    fail(std::string(what) + ": " + std::to_string(stream.count) + " grants took " + std::to_string(grant_span) +
         " cycles");
}

void expect_rate(const Stream& stream, const char* what) {
  uint64_t span = stream.last - stream.first + 1;
  std::printf("%-40s %d requests in %llu cycles\n", what, stream.count, static_cast<unsigned long long>(span));
  if (span > static_cast<uint64_t>(stream.count) + 1)
    fail(std::string(what) + ": " + std::to_string(stream.count) + " requests took " + std::to_string(span) +
         " cycles");
}

}  // namespace

// a port that asks in every cycle is served in every cycle, alone and beside
// other ports on other banks
void test_stream(Bench& bench) {
  bench.reset_and_sweep(3);
  const uint32_t g2 = 2u << 17;
  const uint32_t g3 = 3u << 17;
  const uint32_t g4 = 4u << 17;
  const uint32_t param = 1u << 20;
  int rows = std::min(SPAD_DEPTH, 1024) - 2;

  // one port at a time
  struct Single {
    Stream stream;
    const char* name;
  };
  std::vector<Single> singles = {
      {{spad_ref::kStr, g2 + 0x20, 64, rows, false, false, 0}, "str rows of one lane set"},
      {{spad_ref::kStr, g2, 32, 2 * rows, false, false, 0}, "str consecutive 32-byte reads"},
      {{spad_ref::kTld, g3, 64, rows, false, true, 0}, "tld 64-byte rows"},
      {{spad_ref::kTld, g3 + 0x20, 32, 2 * rows, false, false, 0}, "tld consecutive 32-byte reads"},
      {{spad_ref::kRqr, g4 + 0x20, 256, rows / 4, false, false, 0}, "rqr rows at a pitch"},
      {{spad_ref::kRqw, g4 + 0x08, 128, rows / 2, true, true, 0x00ffffffffffff00ull}, "rqw full lanes at a pitch"},
      {{spad_ref::kDmaw, g2, 32, 2 * rows, true, false, 0xffffffffull}, "dmaw consecutive beats"},
      {{spad_ref::kDmar, g2, 32, 2 * rows, false, false, 0}, "dmar consecutive beats"},
      {{spad_ref::kDmaw, param, 8, 1024, true, false, 0xffull}, "dmaw parameter words"},
      {{spad_ref::kLnm, g3, 64, rows, true, true, ~0ull}, "lnm 64-byte writes"},
      {{spad_ref::kLnm, g3 + 0x18, 64, rows, false, true, 0}, "lnm 64-byte reads, wrapping"},
      {{spad_ref::kSmx, g4, 32, 2 * rows, false, false, 0}, "smx consecutive reads"},
      {{spad_ref::kErw, g2 + 0x38, 64, rows, true, false, 0xffull}, "erw words at a pitch"},
      {{spad_ref::kDmaw, g2, 32, 2 * rows, true, false, 0xffffffffull, g3 + 0x20},
       "dmaw alternating between two groups"},
      {{spad_ref::kTld, g3, 64, rows, false, true, 0, g4 + 0x40}, "tld alternating between two groups"},
  };
  for (Single& single : singles) {
    std::vector<Stream> streams = {single.stream};
    run_streams(bench, streams);
    expect_rate(streams[0], single.name);
  }

  // several ports at once on banks of their own
  std::vector<Stream> streams = {
      {spad_ref::kStr, g2, 64, rows, false, false, 0},
      {spad_ref::kRqr, g2 + 0x20, 64, rows, false, false, 0},
      {spad_ref::kTld, g3, 64, rows, false, true, 0},
      {spad_ref::kDmaw, g4, 32, 2 * rows, true, false, 0xffffffffull},
      {spad_ref::kDmar, param, 8, rows, false, false, 0},
  };
  run_streams(bench, streams);
  expect_rate(streams[0], "str beside four other ports");
  expect_rate(streams[1], "rqr on the other lanes of its group");
  expect_rate(streams[2], "tld beside four other ports");
  expect_rate(streams[3], "dmaw beside four other ports");
  expect_rate(streams[4], "dmar on the parameter store");
}

namespace {

// a request of the given port and width whose slots in bad_slots hold
// double-bit errors; writes carry partial strobes on those slots, so their
// read halves meet the errors, and random strobes elsewhere
Request words_request(Bench& bench, int port, bool wide, uint32_t addr, const std::vector<int>& bad_slots) {
  auto& rng = bench.rng();
  Request request;
  request.port = port;
  request.wide = wide;
  request.addr = addr;
  request.write = port == spad_ref::kRqw;
  if (port == spad_ref::kSmx || port == spad_ref::kLnm) request.write = rng() % 2;
  if (!request.write) return request;
  int slots = Bench::port_bytes(port) / 8;
  for (int index = 0; index < 64; ++index) request.data[index] = static_cast<uint8_t>(rng());
  for (int slot = 0; slot < slots; ++slot) {
    bool bad = std::find(bad_slots.begin(), bad_slots.end(), slot) != bad_slots.end();
    uint64_t strobes = bad ? (0x0full << (4 * (rng() % 2))) : ((rng() % 2) ? 0xffull : 0x00ull);
    request.strobes |= strobes << (8 * slot);
  }
  return request;
}

// start address of a window of the given lanes in a random group and row,
// wrapping into the next row when the start lane asks for it
uint32_t window_start(Bench& bench, int lanes, bool wrap) {
  auto& rng = bench.rng();
  uint32_t group = 2 + rng() % 6;
  uint32_t row = rng() % (SPAD_DEPTH - 1);
  uint32_t lane = wrap ? 8 - 1 - rng() % (lanes - 1) : rng() % (9 - lanes);
  return (group << 17) | (row << 6) | (lane << 3);
}

int window_slots(int port, bool wide) { return (port == spad_ref::kTld && !wide) ? 4 : Bench::port_bytes(port) / 8; }

std::vector<int> pick_slots(Bench& bench, int slots, int count) {
  std::vector<int> all(slots);
  for (int slot = 0; slot < slots; ++slot) all[slot] = slot;
  std::shuffle(all.begin(), all.end(), bench.rng());
  all.resize(count);
  std::sort(all.begin(), all.end());
  return all;
}

// two flipped bits in each word of bad_slots; the model lists only the
// slots that are part of the request, so each slot is looked up by number
void plant_slots(Bench& bench, const Request& request, const std::vector<int>& bad_slots) {
  std::vector<int> slots;
  std::vector<uint32_t> words = bench.model().words_of(request, &slots);
  for (int slot : bad_slots) {
    auto found = std::find(slots.begin(), slots.end(), slot);
    if (found == slots.end()) fail("bad slot " + std::to_string(slot) + " is not part of the request");
    uint32_t word = words[found - slots.begin()];
    while (bench.model().flips_of(word) < 2) plant(bench, word, 1);
  }
}

// no word of the window holds an error yet
bool window_clean(Bench& bench, const Request& request) {
  for (uint32_t word : bench.model().words_of(request)) {
    if (bench.model().flips_of(word) != 0) return false;
  }
  return true;
}

}  // namespace

// several words of one request with double-bit errors, each reported once,
// in address order, with full event queues and ev_ready held low
void test_words(Bench& bench) {
  bench.reset_and_sweep(3);
  auto& rng = bench.rng();

  // 2, 4 and 8 bad words, each port alone, with and without a wrap
  struct Shape {
    int port;
    bool wide;
  };
  const Shape shapes[] = {{spad_ref::kStr, false}, {spad_ref::kTld, false}, {spad_ref::kTld, true},
                          {spad_ref::kRqr, false}, {spad_ref::kRqw, true},  {spad_ref::kSmx, false},
                          {spad_ref::kLnm, true},  {spad_ref::kDmar, false}};
  uint64_t events_before = bench.events_seen();
  uint64_t expected = 0;
  for (int round = 0; round < 6; ++round) {
    for (const Shape& shape : shapes) {
      int slots = window_slots(shape.port, shape.wide);
      for (int count : {2, 4, 8}) {
        if (count > slots) continue;
        bench.quiesce();
        std::vector<int> bad_slots = pick_slots(bench, slots, count);
        Request request;
        do {
          request = words_request(bench, shape.port, shape.wide, window_start(bench, slots, round % 2), bad_slots);
        } while (!window_clean(bench, request));
        plant_slots(bench, request, bad_slots);
        bench.hold_port(shape.port, request);
        bench.drain();
        expected += count;
      }
    }
  }
  if (bench.events_seen() - events_before != expected)
    fail(std::to_string(bench.events_seen() - events_before) + " events for " + std::to_string(expected) +
         " bad words");
  std::printf("single requests: %llu events\n", static_cast<unsigned long long>(expected));

  // every reading port in the same cycle on a group of its own
  for (int round = 0; round < 16; ++round) {
    bench.quiesce();
    std::vector<int> ports;
    int group = 2;
    for (const Shape& shape : shapes) {
      if (shape.port == spad_ref::kTld && shape.wide != (round % 2 == 1)) continue;
      if (group > 7) break;
      int slots = window_slots(shape.port, shape.wide);
      uint32_t row = rng() % (SPAD_DEPTH - 1);
      uint32_t lane = rng() % 8;
      uint32_t addr = (static_cast<uint32_t>(group++) << 17) | (row << 6) | (lane << 3);
      std::vector<int> bad_slots = pick_slots(bench, slots, 2 + rng() % (slots - 1));
      Request request = words_request(bench, shape.port, shape.wide, addr, bad_slots);
      plant_slots(bench, request, bad_slots);
      bench.hold_port(shape.port, request);
      ports.push_back(shape.port);
    }
    bench.step(false);
    for (int port : ports) {
      if (!bench.take_accepted(port)) fail(std::string(kPortName[port]) + " not accepted beside the others");
    }
    bench.drain();
  }

  // a full queue on one port while its head entry presents word by word
  bench.quiesce();
  const uint32_t base = (5u << 17) | (8u << 6);
  const int requests = 24;
  for (int index = 0; index < requests; ++index) {
    uint32_t addr = base + 64 * static_cast<uint32_t>(index / 2) + 32 * static_cast<uint32_t>(index % 2);
    Request request;
    request.port = spad_ref::kStr;
    request.addr = addr;
    plant_slots(bench, request, {0, 1, 2, 3});
  }
  bench.stop_events(true);
  bench.take_accepted(spad_ref::kStr);
  int sent = 0;
  int accepted = 0;
  int most = 0;
  uint64_t last_accept = bench.cycle();
  while (bench.cycle() - last_accept < 64) {
    if (!bench.port_busy(spad_ref::kStr) && sent < requests) {
      Request request;
      request.port = spad_ref::kStr;
      request.addr = base + 64 * static_cast<uint32_t>(sent / 2) + 32 * static_cast<uint32_t>(sent % 2);
      bench.hold_port(spad_ref::kStr, request);
      ++sent;
    }
    bench.step(false);
    if (bench.take_accepted(spad_ref::kStr)) {
      ++accepted;
      last_accept = bench.cycle();
    }
    most = std::max(most, static_cast<int>(bench.top()->evq_most));
  }
  if (!bench.top()->ev_valid) fail("no event presented while ev_ready was low");
  if (accepted >= requests) fail("the port was never held off by its full event queue");
  std::printf("full queue: %d requests accepted, fullest queue %d\n", accepted, most);
  if (most < 8) fail("the event queue held at most " + std::to_string(most) + " entries");

  // take two words of the head entry, which stays and keeps the port held off
  for (int take = 0; take < 2; ++take) {
    bench.stop_events(false);
    bench.step(false);
    bench.stop_events(true);
    bench.step(false);
  }
  for (int wait = 0; wait < 32; ++wait) {
    bench.step(false);
    if (bench.take_accepted(spad_ref::kStr)) fail("str accepted while its queue was full");
    if (bench.top()->evq_most < 8) fail("the head entry left its queue before its last word");
    if (bench.top()->idle) fail("idle high while an entry presents");
  }
  bench.stop_events(false);
  bench.traffic().ev_hold = 0.2;
  bench.traffic().ev_hold_max = 4;
  bench.drain();
  bench.traffic().ev_hold = 0;
  bench.drain();
  std::printf("full queue drained, %llu events in all\n", static_cast<unsigned long long>(bench.events_seen()));
}

// A port that asks in every cycle gets one request a cycle, measured on the
// stream, the tile loader, the requantizer's writes and the DMA, each alone,
// all four at once, and the stream again behind a backlog of events.
void test_rate(Bench& bench) {
  bench.reset_and_sweep(3);
  const uint32_t g1 = 1u << 17;
  const uint32_t g3 = 3u << 17;
  const uint32_t g5 = 5u << 17;
  const uint32_t g6 = 6u << 17;
  const uint32_t param = 1u << 20;
  const int count = std::min(SPAD_DEPTH, 512);

  struct Single {
    Stream stream;
    const char* name;
  };
  std::vector<Single> singles = {
      {{spad_ref::kStr, g1, 32, 2 * count, false, false, 0}, "str 32-byte reads"},
      {{spad_ref::kTld, g3, 64, count, false, true, 0}, "tld 64-byte reads"},
      {{spad_ref::kTld, g3 + 0x20, 32, 2 * count - 1, false, false, 0}, "tld 32-byte reads from lane 4"},
      {{spad_ref::kRqw, g5, 64, count, true, true, ~0ull}, "rqw 64-byte writes"},
      {{spad_ref::kRqw, g5 + 0x08, 128, count / 2, true, true, 0x00ffffffffffff00ull}, "rqw writes at a pitch"},
      {{spad_ref::kDmaw, g6, 32, 2 * count, true, false, 0xffffffffull}, "dmaw beats"},
      {{spad_ref::kDmaw, param, 8, count, true, false, 0xffull}, "dmaw parameter words"},
  };
  for (Single& single : singles) {
    std::vector<Stream> streams = {single.stream};
    run_streams(bench, streams);
    expect_full_rate(streams[0], single.name);
  }

  // the four ports together, each on banks of its own
  std::vector<Stream> together = {
      {spad_ref::kStr, g1, 64, count, false, false, 0},
      {spad_ref::kTld, g3, 64, count, false, true, 0},
      {spad_ref::kRqw, g5, 64, count, true, true, ~0ull},
      {spad_ref::kDmaw, g1 + 0x20, 64, count, true, false, 0xffffffffull},
  };
  run_streams(bench, together);
  expect_full_rate(together[0], "str beside tld, rqw and dmaw");
  expect_full_rate(together[1], "tld beside str, rqw and dmaw");
  expect_full_rate(together[2], "rqw beside str, tld and dmaw");
  expect_full_rate(together[3], "dmaw beside str, tld and rqw");

  // Three requests with a double-bit error each stay queued as events with
  // ev_ready low, and the stream behind them keeps its rate.
  bench.quiesce();
  for (int index = 0; index < 3; ++index) {
    Request request;
    request.port = spad_ref::kStr;
    request.addr = g1 + 0x40 * static_cast<uint32_t>(index);
    plant_slots(bench, request, {1});
  }
  bench.stop_events(true);
  std::vector<Stream> backlog = {{spad_ref::kStr, g1, 64, count, false, false, 0}};
  uint64_t start = bench.cycle();
  for (Stream& stream = backlog[0];;) {
    if (bench.take_accepted(stream.port)) {
      if (stream.first == 0) stream.first = bench.cycle() - 1;
      stream.last = bench.cycle() - 1;
    }
    if (bench.take_granted(stream.port)) {
      if (stream.granted++ == 0) stream.first_grant = bench.cycle() - 1;
      stream.last_grant = bench.cycle() - 1;
    }
    if (!bench.port_busy(stream.port) && stream.sent < stream.count) {
      Request request;
      request.port = stream.port;
      request.addr = stream.addr + stream.stride * static_cast<uint32_t>(stream.sent++);
      bench.hold_port(stream.port, request);
    }
    if (stream.sent == stream.count && !bench.port_busy(stream.port) && bench.buffered(stream.port) == 0) break;
    bench.step(false);
    if (bench.cycle() - start > 10000) fail("the stream behind the backlog did not finish");
  }
  bench.step(false);
  if (bench.take_granted(spad_ref::kStr)) {
    backlog[0].granted++;
    backlog[0].last_grant = bench.cycle() - 1;
  }
  if (bench.events_due() != 3) fail(std::to_string(bench.events_due()) + " events queued, expected 3");
  if (!bench.top()->ev_valid || bench.top()->evq_most < 2)
    fail("the backlog was not held, " + std::to_string(bench.top()->evq_most) + " entries queued");
  expect_full_rate(backlog[0], "str behind three queued events");
  bench.stop_events(false);
  bench.drain();

  for (int port : {spad_ref::kStr, spad_ref::kTld}) {
    std::printf("%s shortest latency %llu cycles\n", kPortName[port],
                static_cast<unsigned long long>(bench.latency_min(port)));
    if (bench.latency_min(port) != kReadLatency)
      fail(std::string(kPortName[port]) + " shortest latency " + std::to_string(bench.latency_min(port)) +
           ", expected " + std::to_string(kReadLatency));
  }
}

// windows that wrap from the last row of a group into row 0 of the next,
// against requests of the next group, with read lanes partly enabled and
// errors on both sides of the boundary
void test_carry(Bench& bench, uint64_t cycles) {
  bench.reset_and_sweep(3);
  auto& rng = bench.rng();
  Traffic& traffic = bench.traffic();
  set_all(traffic, 0.6);
  traffic.start[spad_ref::kErw] = 0.02;
  traffic.hot = true;
  traffic.hot_pair = true;
  traffic.hot_rows = 2;
  traffic.hot_end = 0.6;
  traffic.lane_mask = 0.5;
  traffic.write = 0.3;
  traffic.partial = 0.4;
  traffic.param = 0.02;
  traffic.ev_hold = 0.005;
  traffic.ev_hold_max = 40;
  uint64_t end = bench.cycle() + cycles;
  int round = 0;
  while (bench.cycle() < end) {
    traffic.hot_group = round++ % (spad_ref::kGroups - 1);
    bench.quiesce();
    for (int index = 0; index < 12; ++index) {
      bool below = rng() % 2;
      uint32_t group = traffic.hot_group + (below ? 0 : 1);
      uint32_t row = below ? SPAD_DEPTH - 1 : 0;
      uint32_t word = (group << 17) | (row << 6) | ((rng() % spad_ref::kLanes) << 3);
      if (bench.model().flips_of(word) == 0) plant(bench, word, rng() % 3 == 0 ? 1 : 2);
    }
    for (int index = 0; index < 500; ++index) bench.step();
  }
  traffic.ev_hold = 0;
  bench.drain();
  std::printf("carried requests %llu, events in the next group %llu, reads with lanes off %llu\n",
              static_cast<unsigned long long>(bench.carried()), static_cast<unsigned long long>(bench.carry_events()),
              static_cast<unsigned long long>(bench.masked()));
  if (bench.carried() < 2000) fail("only " + std::to_string(bench.carried()) + " carried requests");
  if (bench.carry_events() < 20) fail("only " + std::to_string(bench.carry_events()) + " events after a carry");
  if (bench.masked() < 1000) fail("only " + std::to_string(bench.masked()) + " reads with lanes off");
}
