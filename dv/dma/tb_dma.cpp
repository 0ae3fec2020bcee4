#include "Vsmn_dma.h"
#include "smn_tb.h"

#include <zlib.h>

#include <algorithm>
#include <array>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <unordered_map>
#include <vector>

using namespace smn;

namespace {

constexpr unsigned kBeat = 32;
constexpr unsigned kIdFetch = 0;
constexpr unsigned kIdLoad = 1;
constexpr unsigned kIdWeight = 2;
constexpr unsigned kIdStore = 3;
constexpr unsigned kIdRecord = 4;
constexpr int kOkay = 0;
constexpr int kSlverr = 2;
constexpr int kDecerr = 3;
constexpr unsigned kUnitDma = 3;
constexpr unsigned kEvCrc = 0x22;
constexpr unsigned kEvTag = 0x23;
constexpr unsigned kEvRdSlverr = 0x24;
constexpr unsigned kEvRdDecerr = 0x25;
constexpr unsigned kEvWrSlverr = 0x26;
constexpr unsigned kEvWrDecerr = 0x27;
constexpr unsigned kEvTimeout = 0x40;
constexpr uint32_t kParamBit = 1u << 20;
constexpr unsigned kSpadLatency = 5;
constexpr unsigned kMaxOutstanding = 32;
constexpr uint8_t kErrorMarker = 0xe5;

using Beat = std::array<uint8_t, kBeat>;

template <class Wide>
void put_beat(Wide& wide, const Beat& beat) {
  for (unsigned word = 0; word < kBeat / 4; ++word) {
    wide[word] = beat[4 * word] | (beat[4 * word + 1] << 8) | (beat[4 * word + 2] << 16) |
                 (static_cast<uint32_t>(beat[4 * word + 3]) << 24);
  }
}

template <class Wide>
Beat get_beat(const Wide& wide) {
  Beat beat;
  for (unsigned word = 0; word < kBeat / 4; ++word) {
    for (unsigned byte = 0; byte < 4; ++byte) beat[4 * word + byte] = wide[word] >> (8 * byte);
  }
  return beat;
}

// memory never written reads as a fixed function of its address
uint8_t fill_byte(uint64_t address) {
  uint64_t x = (address >> 3) * 0x9e3779b97f4a7c15ull;
  x ^= x >> 29;
  x *= 0xbf58476d1ce4e5b9ull;
  x ^= x >> 32;
  return static_cast<uint8_t>(x >> ((address & 7) * 8));
}

struct Memory {
  std::unordered_map<uint64_t, uint8_t> written;
  uint8_t get(uint64_t address) const {
    auto found = written.find(address);
    return found == written.end() ? fill_byte(address) : found->second;
  }
  void set(uint64_t address, uint8_t value) { written[address] = value; }
  Beat beat(uint64_t address) const {
    Beat out;
    for (unsigned i = 0; i < kBeat; ++i) out[i] = get(address + i);
    return out;
  }
};

struct ReadBurst {
  unsigned id;
  uint64_t address;
  unsigned beats;
  unsigned sent = 0;
  uint64_t ready_at;
  uint64_t issued_at = 0;
  bool mark_errors = true;
  unsigned pause_beat = ~0u;
  uint64_t pause_until = 0;
  std::vector<int> resp;
  bool orphan = false;
};

struct WriteBurst {
  unsigned id;
  uint64_t address;
  unsigned beats;
  unsigned received = 0;
  std::vector<Beat> data;
  uint64_t issued_at = 0;
  bool before_reset = false;
  bool orphan = false;
};

struct WriteResponse {
  unsigned id;
  uint64_t address;
  uint64_t ready_at;
  uint64_t issued_at = 0;
  int resp;
  bool orphan = false;
};

// an address handshake and the transactions then in flight, itself included
struct Issue {
  uint64_t cycle;
  unsigned id;
  uint64_t address;
  unsigned in_flight;
};

struct Event {
  unsigned code;
  uint64_t address;
  bool operator==(const Event& other) const {
    return code == other.code && address == other.address;
  }
  bool operator<(const Event& other) const {
    return code != other.code ? code < other.code : address < other.address;
  }
};

struct SlaveConfig {
  unsigned latency_min = 0;
  unsigned latency_max = 300;
  unsigned stall = 20;
  unsigned read_error = 0;
  unsigned write_error = 0;
  unsigned late_error_last = 0;
  // an error write response waits for a read beat that raises an event
  bool pair_errors = false;
};

struct LoadCommand {
  uint64_t mem;
  uint32_t spad;
  uint32_t row_bytes;
  uint32_t rows;
  uint32_t mem_stride;
  uint32_t spad_stride;
};

struct WeightCommand {
  uint64_t mem;
  uint32_t spad;
  uint32_t payload;
  unsigned blocks;
  uint16_t tag;
  uint16_t first_block;
  std::vector<int> fault;  // 0 good, 1 crc, 2 tag, 3 length, 4 read error
};

struct FetchRequest {
  bool program;
  uint64_t address;
  unsigned beats;
};

struct RecordRequest {
  uint64_t address;
  Beat data;
};

class Harness {
 public:
  Harness(VerilatedContext* context, Vsmn_dma* dut, Report* report)
      : context_(context),
        dut_(dut),
        report_(report),
        bench_(context, dut, report, 4000000),
        random_(report->seed()),
        spad_(1u << 20),
        param_(16384) {
    for (auto& byte : spad_) byte = static_cast<uint8_t>(random_.next());
    idle_inputs();
  }

  Report& report() { return *report_; }
  Random& random() { return random_; }
  SlaveConfig slave;
  unsigned spad_ready = 75;
  // the scratchpad acknowledges a write this many cycles after its handshake,
  // in order and one a cycle, with at most eight writes waiting
  unsigned wack_delay_min = 6;
  unsigned wack_delay_max = 6;
  // ready is drawn in every cycle whatever the request, and in
  // spad_extra_chance percent of the reads the scratchpad adds spad_extra_min
  // to spad_extra_max cycles to the pipeline's latency, keeping its order
  unsigned spad_extra_chance = 0;
  unsigned spad_extra_min = 1;
  unsigned spad_extra_max = 1;
  bool gate_open = true;
  bool abort = false;
  bool hold_wready = false;
  uint32_t timeout = 0;
  // the error manager holds ev_ready low for stretches of up to ev_hold_max cycles
  unsigned ev_hold_chance = 0;
  unsigned ev_hold_max = 0;
  bool ev_block = false;
  // scratchpad bytes of a store are overwritten once st_read_done has released them
  bool scramble_released = false;

  uint64_t cycle() const { return bench_.cycle(); }
  bool running() const { return bench_.running() && report_->ok(); }

  // one clock cycle with every model step around it
  void step() {
    drive();
    dut_->eval();
    observe();
    bench_.tick();
    after_tick();
  }

  void run(unsigned cycles) {
    for (unsigned i = 0; i < cycles && running(); ++i) step();
  }

  template <class Condition>
  bool wait(Condition done, uint64_t limit, const char* what) {
    for (uint64_t i = 0; i < limit && running(); ++i) {
      if (done()) return true;
      step();
    }
    if (done()) return true;
    if (running()) report_->fail("%s: not within %" PRIu64 " cycles", what, limit);
    return false;
  }

  void power_on() {
    dut_->rst_n = 0;
    dut_->engine_rst_n = 0;
    for (int i = 0; i < 8; ++i) {
      step();
      check_reset_quiet();
    }
    dut_->rst_n = 1;
    dut_->engine_rst_n = 1;
    sweep_left_ = 64;
  }

  // command queues
  void load(const LoadCommand& command) { loads_.push_back(command); }
  void store(const LoadCommand& command) { stores_.push_back(command); }
  void weight(const WeightCommand& command) { weights_.push_back(command); }
  void fetch(const FetchRequest& request) {
    (request.program ? pf_queue_ : dq_queue_).push_back(request);
  }
  void record(const RecordRequest& request) { records_.push_back(request); }

  bool quiet() const {
    return loads_.empty() && stores_.empty() && weights_.empty() && dq_queue_.empty() &&
           pf_queue_.empty() && records_.empty() && loads_active_.empty() &&
           stores_active_.empty() && weights_active_.empty() && dq_active_.empty() &&
           pf_active_.empty() && records_active_.empty();
  }
  bool idle() const { return dut_->idle; }
  bool event_shown() const { return dut_->ev_valid; }
  unsigned reads_out() const { return reads_out_; }
  unsigned writes_out() const { return writes_out_; }
  unsigned max_reads() const { return max_reads_; }
  unsigned max_writes() const { return max_writes_; }
  uint64_t r_beats() const { return r_beats_; }
  uint64_t w_beats() const { return w_beats_; }
  uint64_t loads_done() const { return loads_done_; }
  uint64_t stores_done() const { return stores_done_; }
  uint64_t blocks_ok() const { return blocks_ok_; }
  uint64_t weights_done() const { return weights_done_; }
  uint64_t writes_acked() const { return writes_acked_; }
  uint64_t fetch_beats() const { return fetch_beats_; }
  uint64_t records_done() const { return records_done_; }
  uint64_t records_timed_out() const { return records_timed_out_; }
  uint64_t writes_made() const { return writes_made_; }
  uint64_t loads_late_ack() const { return loads_late_ack_; }
  uint64_t blocks_late_ack() const { return blocks_late_ack_; }
  uint64_t late_drops() const { return late_drops_; }
  uint64_t store_reads_done() const { return store_reads_done_; }
  uint64_t error_pairs() const { return error_pairs_; }
  uint64_t events_held() const { return events_held_; }
  const std::vector<std::pair<uint64_t, Event>>& event_log() const { return event_log_; }
  const std::vector<Issue>& ar_log() const { return ar_log_; }
  const std::vector<Issue>& aw_log() const { return aw_log_; }
  const std::vector<uint64_t>& ld_accepts() const { return ld_accepts_; }
  const std::vector<uint64_t>& st_accepts() const { return st_accepts_; }
  void log_bus(bool on) {
    log_bus_ = on;
    ar_log_.clear();
    aw_log_.clear();
    ld_accepts_.clear();
    st_accepts_.clear();
  }
  unsigned orphans_seen() const { return orphans_seen_; }
  const std::vector<Event>& events() const { return events_; }
  std::multiset<Event>& expected_events() { return expected_; }
  Memory& memory() { return memory_; }
  std::vector<uint8_t>& spad() { return spad_; }
  void clear_events() {
    events_.clear();
    expected_.clear();
  }

  // the slave keeps the response of the next matching transaction back
  void withhold_read(unsigned id, uint64_t delay, unsigned after_beats = 0) {
    withhold_after_ = after_beats;
    withhold_read_id_ = static_cast<int>(id);
    withhold_delay_ = delay;
    withheld_address_ = ~0ull;
  }
  void withhold_write(unsigned id, uint64_t delay) {
    withhold_write_id_ = static_cast<int>(id);
    withhold_delay_ = delay;
    withheld_address_ = ~0ull;
  }
  // the next response on the identifier comes exactly delay cycles after its
  // address handshake, which times it out only when expected
  void respond_at(unsigned id, bool write, uint64_t delay, bool times_out) {
    if (write) {
      withhold_write(id, delay);
    } else {
      withhold_read(id, delay);
    }
    withhold_from_address_ = write;
    withhold_times_out_ = times_out;
  }
  void respond_normally() {
    withhold_from_address_ = false;
    withhold_times_out_ = true;
  }
  bool withheld_timed_out() const {
    return withheld_address_ != ~0ull && timed_out_.count(withheld_address_) != 0;
  }
  bool orphans_pending() const {
    for (auto& entry : reads_)
      for (auto& burst : entry.second)
        if (burst.orphan) return true;
    for (auto& entry : bresp_)
      for (auto& response : entry.second)
        if (response.orphan) return true;
    for (auto& burst : aw_order_)
      if (burst.before_reset) return true;
    return false;
  }

  void engine_reset() {
    dut_->engine_rst_n = 0;
    step();
    dut_->engine_rst_n = 1;
    // whatever was outstanding is now orphaned by the design
    for (auto& entry : reads_)
      for (auto& burst : entry.second) burst.orphan = true;
    for (auto& entry : bresp_)
      for (auto& response : entry.second) response.orphan = true;
    for (auto& burst : aw_order_) burst.before_reset = true;
    unposted_.clear();
    for (auto& pending : aw_pending_orphan_) pending = true;
    spad_reads_.clear();
    spad_dropped_ = 0;
    if (ar_presented_) ar_cancelled_ = true;
    if (aw_presented_) aw_cancelled_ = true;
    forget_commands();
    forget_writes();
    sweep_left_ = 64;
  }

  // A short abort. The commands it drops are forgotten, and the scratchpad
  // reads still in flight come back afterwards and must be dropped.
  void abort_pulse(unsigned cycles) {
    spad_dropped_ = spad_reads_.size();
    abort = true;
    run(cycles);
    abort = false;
    forget_commands();
  }

  void power_reset() {
    dut_->rst_n = 0;
    dut_->engine_rst_n = 0;
    for (int i = 0; i < 4; ++i) {
      step();
      check_reset_quiet();
    }
    dut_->rst_n = 1;
    dut_->engine_rst_n = 1;
    reads_.clear();
    bresp_.clear();
    aw_order_.clear();
    aw_pending_orphan_.clear();
    spad_reads_.clear();
    spad_dropped_ = 0;
    r_valid_ = false;
    b_valid_ = false;
    ev_waiting_ = false;
    ar_presented_ = false;
    aw_presented_ = false;
    ar_cancelled_ = false;
    aw_cancelled_ = false;
    reads_out_ = 0;
    writes_out_ = 0;
    forget_commands();
    forget_writes();
    sweep_left_ = 64;
  }

  void dump() const {
    std::printf("queued: ld %zu st %zu wt %zu dq %zu pf %zu rec %zu; active: ld %zu st %zu wt %zu dq %zu pf %zu rec %zu; idle %d reads %u writes %u aw_order %zu\n",
                loads_.size(), stores_.size(), weights_.size(), dq_queue_.size(), pf_queue_.size(),
                records_.size(), loads_active_.size(), stores_active_.size(), weights_active_.size(),
                dq_active_.size(), pf_active_.size(), records_active_.size(), dut_->idle, reads_out_,
                writes_out_, aw_order_.size());
  }

  void summary() const {
    dump();
    std::printf("cycle %" PRIu64 ": %" PRIu64 " loads, %" PRIu64 " stores, %" PRIu64
                " blocks ok, %" PRIu64 " fetch beats, %" PRIu64 " records, %zu events, peak %u reads %u writes\n",
                cycle(), loads_done_, stores_done_, blocks_ok_, fetch_beats_, records_done_,
                events_.size(), max_reads_, max_writes_);
  }

  void finish_checks() {
    summary();
    report_->check(quiet(), "commands left unfinished");
    std::multiset<Event> seen(events_.begin(), events_.end());
    if (seen != expected_) {
      for (auto& event : expected_)
        if (!seen.count(event))
          report_->fail("missing event 0x%02x at 0x%010" PRIx64, event.code, event.address);
      for (auto& event : seen)
        if (!expected_.count(event))
          report_->fail("unexpected event 0x%02x at 0x%010" PRIx64, event.code, event.address);
    }
    report_->check(true, "event list compared");
  }

 private:
  void idle_inputs() {
    dut_->engine_rst_n = 0;
    dut_->cfg_axi_timeout = 0;
    dut_->__SYM__abort = 0;
    dut_->write_gate_open = 1;
    dut_->m_axi_awready = 0;
    dut_->m_axi_wready = 0;
    dut_->m_axi_bvalid = 0;
    dut_->m_axi_arready = 0;
    dut_->m_axi_rvalid = 0;
    dut_->dq_req_valid = 0;
    dut_->pf_req_valid = 0;
    dut_->ld_valid = 0;
    dut_->st_valid = 0;
    dut_->wt_valid = 0;
    dut_->rec_valid = 0;
    dut_->spw_req_ready = 0;
    dut_->spw_wack = 0;
    dut_->spr_req_ready = 0;
    dut_->spr_rsp_valid = 0;
    dut_->ev_ready = 1;
  }

  // the scratchpad's engine reset drops the acknowledgements it still owes
  void forget_writes() {
    wack_due_.clear();
    last_write_.clear();
    writes_acked_ = writes_made_;
  }

  void forget_commands() {
    loads_active_.clear();
    stores_active_.clear();
    weights_active_.clear();
    dq_active_.clear();
    pf_active_.clear();
    records_active_.clear();
    loads_.clear();
    stores_.clear();
    weights_.clear();
    dq_queue_.clear();
    pf_queue_.clear();
    records_.clear();
    block_index_ = 0;
    store_read_beats_.clear();
    returned_beats_ = 0;
    store_beats_released_ = 0;
  }

  void check_reset_quiet() {
    report_->check(!dut_->m_axi_arvalid && !dut_->m_axi_awvalid && !dut_->m_axi_wvalid &&
                       !dut_->m_axi_rready && !dut_->m_axi_bready,
                   "bus active during reset at cycle %" PRIu64, cycle());
  }

  bool stall() { return random_.chance(slave.stall); }
  uint64_t latency() {
    return slave.latency_min + random_.below(slave.latency_max - slave.latency_min + 1);
  }

  void drive() {
    bool engine_up = dut_->rst_n && dut_->engine_rst_n;
    dut_->cfg_axi_timeout = timeout;
    dut_->__SYM__abort = abort;
    dut_->write_gate_open = gate_open;
    if (sweep_left_ > 0 && engine_up) --sweep_left_;
    bool spad_up = engine_up && sweep_left_ == 0;

    // slave ready signals
    dut_->m_axi_arready = !stall();
    dut_->m_axi_awready = !stall();
    dut_->m_axi_wready = !hold_wready && !stall();

    // read data, interleaved across identifiers at beat level
    if (!r_valid_ && !random_.chance(slave.stall)) {
      std::vector<unsigned> ready;
      for (auto& entry : reads_) {
        if (entry.second.empty()) continue;
        const ReadBurst& head = entry.second.front();
        bool paused = head.sent == head.pause_beat && cycle() < head.pause_until;
        if (head.ready_at <= cycle() && !paused) ready.push_back(entry.first);
      }
      if (!ready.empty()) {
        r_id_ = ready[random_.below(ready.size())];
        r_valid_ = true;
        // an error on the last beat lands while the abort drains
        ReadBurst& burst = reads_[r_id_].front();
        if (abort && slave.late_error_last && burst.sent + 1 == burst.beats &&
            !burst.orphan && random_.chance(slave.late_error_last)) {
          if (burst.resp.back() == kOkay) {
            bool earlier = false;
            for (unsigned i = 0; i + 1 < burst.beats; ++i) earlier |= burst.resp[i] != kOkay;
            burst.resp.back() = kSlverr;
            if (burst.id == kIdFetch) fetch_plan_[burst.address] = burst.resp;
            if (!earlier) expect_read_error(burst);
          }
        }
      }
    }
    dut_->m_axi_rvalid = r_valid_;
    if (r_valid_) {
      ReadBurst& burst = reads_[r_id_].front();
      dut_->m_axi_rid = r_id_;
      // error beats, and for the scratchpad sources the rest of their burst, may carry
      // a marker that must never reach the scratchpad
      bool marked = burst.mark_errors && burst.resp[burst.sent] != kOkay;
      if (burst.id != kIdFetch)
        for (unsigned i = 0; i < burst.sent; ++i) marked |= burst.mark_errors && burst.resp[i] != kOkay;
      Beat beat = memory_.beat(burst.address + burst.sent * kBeat);
      if (marked) beat.fill(kErrorMarker);
      put_beat(dut_->m_axi_rdata, beat);
      dut_->m_axi_rresp = burst.resp[burst.sent];
      dut_->m_axi_rlast = burst.sent + 1 == burst.beats;
    }

    bool r_event = false;
    if (r_valid_) {
      const ReadBurst& burst = reads_[r_id_].front();
      bool earlier = false;
      for (unsigned i = 0; i < burst.sent; ++i) earlier |= burst.resp[i] != kOkay;
      r_event = !burst.orphan && !earlier && burst.resp[burst.sent] != kOkay;
    }
    if (!b_valid_ && !random_.chance(slave.stall)) {
      std::vector<unsigned> ready;
      for (auto& entry : bresp_) {
        if (entry.second.empty() || entry.second.front().ready_at > cycle()) continue;
        const WriteResponse& response = entry.second.front();
        bool wait_pair = slave.pair_errors && !r_event && response.resp != kOkay &&
                         !response.orphan && cycle() < response.ready_at + 400;
        if (!wait_pair) ready.push_back(entry.first);
      }
      if (!ready.empty()) {
        b_id_ = ready[random_.below(ready.size())];
        b_valid_ = true;
      }
    }
    dut_->m_axi_bvalid = b_valid_;
    if (b_valid_) {
      dut_->m_axi_bid = b_id_;
      dut_->m_axi_bresp = bresp_[b_id_].front().resp;
    }

    // error manager
    if (ev_hold_left_ > 0) {
      --ev_hold_left_;
    } else if (ev_hold_chance && random_.chance(ev_hold_chance)) {
      ev_hold_left_ = 1 + random_.below(ev_hold_max);
    }
    dut_->ev_ready = !ev_block && ev_hold_left_ == 0;

    // scratchpad
    dut_->spw_req_ready = spad_up && wack_due_.size() < kWackMax && random_.chance(spad_ready);
    dut_->spw_wack = spad_up && !wack_due_.empty() && wack_due_.front() <= cycle();
    dut_->spr_req_ready = spad_up && random_.chance(spad_ready);
    dut_->spr_rsp_valid = 0;
    if (!spad_reads_.empty() && spad_reads_.front().first <= cycle()) {
      uint32_t address = spad_reads_.front().second;
      Beat beat;
      for (unsigned i = 0; i < kBeat; ++i) beat[i] = spad_[(address + i) & 0xfffff];
      dut_->spr_rsp_valid = 1;
      put_beat(dut_->spr_rsp_data, beat);
      dut_->spr_rsp_poison = poison_.count(address & ~31u) != 0;
    }

    // commands
    dut_->ld_valid = !loads_.empty();
    if (!loads_.empty()) {
      const LoadCommand& command = loads_.front();
      dut_->ld_mem_addr = command.mem;
      dut_->ld_spad_addr = command.spad;
      dut_->ld_row_bytes = command.row_bytes;
      dut_->ld_rows = command.rows;
      dut_->ld_mem_stride = command.mem_stride;
      dut_->ld_spad_stride = command.spad_stride;
    }
    dut_->st_valid = !stores_.empty();
    if (!stores_.empty()) {
      const LoadCommand& command = stores_.front();
      dut_->st_mem_addr = command.mem;
      dut_->st_spad_addr = command.spad;
      dut_->st_row_bytes = command.row_bytes;
      dut_->st_rows = command.rows;
      dut_->st_mem_stride = command.mem_stride;
      dut_->st_spad_stride = command.spad_stride;
    }
    dut_->wt_valid = !weights_.empty();
    if (!weights_.empty()) {
      const WeightCommand& command = weights_.front();
      dut_->wt_mem_addr = command.mem;
      dut_->wt_spad_addr = command.spad;
      dut_->wt_payload_bytes = command.payload;
      dut_->wt_blocks = command.blocks;
      dut_->wt_tag = command.tag;
      dut_->wt_first_block = command.first_block;
    }
    dut_->dq_req_valid = !dq_queue_.empty();
    if (!dq_queue_.empty()) {
      dut_->dq_req_addr = dq_queue_.front().address;
      dut_->dq_req_beats = dq_queue_.front().beats;
    }
    dut_->pf_req_valid = !pf_queue_.empty();
    if (!pf_queue_.empty()) {
      dut_->pf_req_addr = pf_queue_.front().address;
      dut_->pf_req_beats = pf_queue_.front().beats;
    }
    dut_->rec_valid = !records_.empty();
    if (!records_.empty()) {
      dut_->rec_addr = records_.front().address;
      put_beat(dut_->rec_data, records_.front().data);
    }
  }

  // a block with a failed read gets no pulse and no crc, tag or length event
  void mark_weight_errors(const ReadBurst& burst) {
    if (std::all_of(burst.resp.begin(), burst.resp.end(), [](int resp) { return resp == kOkay; }))
      return;
    for (auto& command : weights_active_) {
      uint64_t size = uint64_t(command.blocks) * (command.payload + 32);
      if (burst.address >= command.mem && burst.address < command.mem + size) {
        unsigned block = (burst.address - command.mem) / (command.payload + 32);
        uint64_t header = command.mem + uint64_t(block) * (command.payload + 32);
        int fault = command.fault[block];
        if (fault == 1 || fault == 2 || fault == 3) {
          auto found = expected_.find({fault == 1 ? kEvCrc : kEvTag, header});
          if (found != expected_.end()) expected_.erase(found);
        }
        if (fault != 4) command.fault[block] = 4;
      }
    }
  }

  void expect_read_error(const ReadBurst& burst) {
    int first = kOkay;
    for (int resp : burst.resp)
      if (resp != kOkay) {
        first = resp;
        break;
      }
    expected_.insert({first == kDecerr ? kEvRdDecerr : kEvRdSlverr, burst.address});
  }

  int draw_error(unsigned percent) {
    if (!random_.chance(percent)) return kOkay;
    return random_.chance(50) ? kSlverr : kDecerr;
  }

  void observe() {
    uint64_t now = cycle();

    // read address
    bool ar_new = dut_->m_axi_arvalid && !ar_presented_;
    if (ar_new) {
      unsigned id = dut_->m_axi_arid;
      bool orphaned = false;
      for (auto& burst : reads_[id]) orphaned |= burst.orphan;
      report_->check(!orphaned, "read address on identifier %u with an orphan at cycle %" PRIu64,
                     id, now);
      report_->check(!last_abort_ || id == kIdFetch,
                     "read address during abort at cycle %" PRIu64, now);
    }
    last_abort_ = abort;
    ar_presented_ = dut_->m_axi_arvalid && !dut_->m_axi_arready;
    if (dut_->m_axi_arvalid && dut_->m_axi_arready) {
      ReadBurst burst;
      burst.id = dut_->m_axi_arid;
      burst.address = dut_->m_axi_araddr;
      burst.beats = dut_->m_axi_arlen + 1;
      check_burst(burst.address, burst.beats, "read");
      burst.ready_at = now + latency();
      burst.issued_at = now;
      // half of the failed bursts still carry good data
      burst.mark_errors = random_.chance(50);
      burst.orphan = ar_cancelled_ || !dut_->engine_rst_n;
      ar_cancelled_ = false;
      for (unsigned i = 0; i < burst.beats; ++i) burst.resp.push_back(draw_error(slave.read_error));
      if (withhold_read_id_ == static_cast<int>(burst.id) && withhold_after_ > 0) {
        // part of the burst comes in time, the rest late
        burst.pause_beat = std::min(withhold_after_, burst.beats - 1);
        burst.pause_until = now + withhold_delay_;
        withheld_partial_[burst.address] = burst.pause_beat;
        withheld_read_ = burst.address;
        withheld_address_ = burst.address;
        withhold_read_id_ = -1;
      } else if (withhold_read_id_ == static_cast<int>(burst.id)) {
        burst.ready_at = now + withhold_delay_;
        withheld_read_ = burst.address;
        withheld_address_ = burst.address;
        withhold_read_id_ = -1;
        if (withhold_times_out_) {
          withheld_all_.insert(burst.address);
          expected_.insert({kEvTimeout, burst.address});
        }
      } else if (!burst.orphan &&
                 std::any_of(burst.resp.begin(), burst.resp.end(),
                             [](int resp) { return resp != kOkay; })) {
        expect_read_error(burst);
      }
      if (burst.id == kIdFetch) fetch_plan_[burst.address] = burst.resp;
      if (burst.id == kIdWeight) mark_weight_errors(burst);
      reads_[burst.id].push_back(burst);
      ++reads_out_;
      max_reads_ = std::max(max_reads_, reads_out_);
      if (log_bus_) ar_log_.push_back({now, burst.id, burst.address, reads_out_});
      report_->check(reads_out_ <= kMaxOutstanding, "more than 32 reads outstanding");
    }

    // error responses that raise events, on both channels in one cycle
    bool r_event = false;
    if (dut_->m_axi_rvalid && dut_->m_axi_rready) {
      const ReadBurst& burst = reads_[r_id_].front();
      bool earlier = false;
      for (unsigned i = 0; i < burst.sent; ++i) earlier |= burst.resp[i] != kOkay;
      r_event = !burst.orphan && !earlier && burst.resp[burst.sent] != kOkay;
    }
    if (r_event && dut_->m_axi_bvalid && dut_->m_axi_bready && b_id_ == kIdStore &&
        !bresp_[b_id_].front().orphan && bresp_[b_id_].front().resp != kOkay)
      ++error_pairs_;

    // read data
    if (dut_->m_axi_rvalid && dut_->m_axi_rready) {
      ReadBurst& burst = reads_[r_id_].front();
      ++burst.sent;
      ++r_beats_;
      r_valid_ = false;
      if (burst.sent == burst.beats) {
        if (burst.address == withheld_read_) {
          withheld_read_ = ~0ull;
        }
        finished_[burst.address] = {burst.issued_at, now};
        reads_[r_id_].pop_front();
        --reads_out_;
      }
    }

    // write address; the data may only follow the address
    bool aw_new = dut_->m_axi_awvalid && !aw_presented_;
    if (aw_new) {
      unsigned id = dut_->m_axi_awid;
      report_->check(id == kIdRecord || last_gate_, "write address with the gate closed at %" PRIu64,
                     now);
      bool fenced = false;
      bool orphaned = false;
      for (auto& burst : aw_order_) {
        fenced |= burst.before_reset || burst.orphan;
        orphaned |= burst.id == id && (burst.before_reset || burst.orphan);
      }
      for (auto& response : bresp_[id]) orphaned |= response.orphan;
      report_->check(!fenced, "write address before orphaned write data went at %" PRIu64, now);
      report_->check(!orphaned, "write address on identifier %u with an orphan at %" PRIu64, id,
                     now);
    }
    last_gate_ = gate_open;
    aw_presented_ = dut_->m_axi_awvalid && !dut_->m_axi_awready;
    if (dut_->m_axi_awvalid && dut_->m_axi_awready) {
      WriteBurst burst;
      burst.id = dut_->m_axi_awid;
      burst.address = dut_->m_axi_awaddr;
      burst.beats = dut_->m_axi_awlen + 1;
      burst.issued_at = now;
      burst.before_reset = aw_cancelled_ || !dut_->engine_rst_n;
      aw_pending_orphan_.push_back(burst.before_reset);
      aw_cancelled_ = false;
      check_burst(burst.address, burst.beats, "write");
      report_->check(!forbidden_writes_.count(burst.address),
                     "write burst at 0x%010" PRIx64 " carries poisoned data", burst.address);
      aw_order_.push_back(burst);
      ++writes_out_;
      max_writes_ = std::max(max_writes_, writes_out_);
      if (log_bus_) aw_log_.push_back({now, burst.id, burst.address, writes_out_});
      report_->check(writes_out_ <= kMaxOutstanding, "more than 32 writes outstanding");
    }

    // write data
    if (dut_->m_axi_wvalid && dut_->m_axi_wready) {
      ++w_beats_;
      if (aw_order_.empty()) {
        report_->fail("write data with no address at cycle %" PRIu64, now);
      } else {
        WriteBurst& burst = aw_order_.front();
        burst.data.push_back(get_beat(dut_->m_axi_wdata));
        ++burst.received;
        report_->check(dut_->m_axi_wlast == (burst.received == burst.beats),
                       "wlast on beat %u of %u", burst.received, burst.beats);
        report_->check(dut_->m_axi_wstrb == 0xffffffffu, "partial write strobes");
        if (burst.received == burst.beats) {
          // every burst carries what its command read, also one cut off by a reset
          unsigned wrong = 0;
          for (unsigned beat = 0; beat < burst.beats; ++beat)
            for (unsigned i = 0; i < kBeat; ++i) {
              uint64_t address = burst.address + beat * kBeat + i;
              auto want = write_image_.find(address);
              if (want == write_image_.end() || want->second != burst.data[beat][i]) ++wrong;
              memory_.set(address, burst.data[beat][i]);
            }
          report_->check(wrong == 0, "write burst at 0x%010" PRIx64 ": %u bytes differ from the source",
                         burst.address, wrong);
          WriteResponse response;
          response.id = burst.id;
          response.address = burst.address;
          response.ready_at = now + latency();
          response.issued_at = burst.issued_at;
          response.resp = draw_error(slave.write_error);
          response.orphan = aw_pending_orphan_.front() || burst.orphan;
          aw_pending_orphan_.pop_front();
          if (withhold_write_id_ == static_cast<int>(burst.id)) {
            response.ready_at = (withhold_from_address_ ? burst.issued_at : now) + withhold_delay_;
            withheld_address_ = burst.address;
            withhold_write_id_ = -1;
            if (withhold_times_out_) expected_.insert({kEvTimeout, burst.address});
          } else if (!response.orphan && response.resp != kOkay && burst.id == kIdStore) {
            expected_.insert(
                {response.resp == kDecerr ? kEvWrDecerr : kEvWrSlverr, burst.address});
          }
          bresp_[burst.id].push_back(response);
          aw_order_.pop_front();
        }
      }
    }

    // write response
    if (dut_->m_axi_bvalid && dut_->m_axi_bready) {
      WriteResponse response = bresp_[b_id_].front();
      bresp_[b_id_].pop_front();
      finished_[response.address] = {response.issued_at, now};
      --writes_out_;
      b_valid_ = false;
      if (response.id == kIdRecord && !response.orphan) expected_record_err_.push_back(response.resp);
      if (response.id == kIdStore && !response.orphan && response.resp != kOkay)
        unposted_.insert({response.address, cycle()});
    }

    // engine outputs mean nothing until the engine is out of reset
    if (!dut_->rst_n || !dut_->engine_rst_n) return;
    observe_scratchpad();
    observe_events();
    observe_commands();
  }

  static bool store_covers(const LoadCommand& command, uint64_t address) {
    for (uint32_t row = 0; row < command.rows; ++row) {
      uint64_t start = command.mem + uint64_t(row) * command.mem_stride;
      if (address >= start && address < start + command.row_bytes) return true;
    }
    return false;
  }

  void check_burst(uint64_t address, unsigned beats, const char* kind) {
    report_->check(beats >= 1 && beats <= 8, "%s burst of %u beats", kind, beats);
    report_->check((address & 31) == 0, "%s address 0x%" PRIx64 " not aligned", kind, address);
    report_->check((address & 0xfff) + beats * kBeat <= 4096,
                   "%s burst at 0x%" PRIx64 " crosses 4 KiB", kind, address);
    bool read = kind[0] == 'r';
    report_->check((read ? dut_->m_axi_arsize : dut_->m_axi_awsize) == 5, "%s size", kind);
    report_->check((read ? dut_->m_axi_arburst : dut_->m_axi_awburst) == 1, "%s burst type", kind);
    report_->check((read ? dut_->m_axi_arcache : dut_->m_axi_awcache) == 3, "%s cache", kind);
    report_->check((read ? dut_->m_axi_arprot : dut_->m_axi_awprot) == 0, "%s prot", kind);
  }

  void observe_scratchpad() {
    uint64_t now = cycle();
    // a read accepted before an abort still returns, so the unit is not idle before
    report_->check(!dut_->idle || spad_reads_.empty(),
                   "idle with %zu scratchpad reads in flight at cycle %" PRIu64, spad_reads_.size(),
                   now);
    if (dut_->spw_wack) {
      wack_due_.pop_front();
      ++writes_acked_;
    }
    if (dut_->spw_req_valid && dut_->spw_req_ready) {
      uint32_t address = dut_->spw_req_addr;
      Beat beat = get_beat(dut_->spw_req_wdata);
      ++writes_made_;
      last_write_[address] = {writes_made_, now};
      uint64_t due = now + wack_delay_min + random_.below(wack_delay_max - wack_delay_min + 1);
      if (!wack_due_.empty()) due = std::max(due, wack_due_.back() + 1);
      wack_due_.push_back(due);
      report_->check((address & 7) == 0, "scratchpad write address 0x%x", address);
      unsigned width = (address & kParamBit) ? 8 : kBeat;
      report_->check(std::count(beat.begin(), beat.begin() + width, kErrorMarker) != int(width),
                     "data of a failed read written to 0x%x", address);
      if (address & kParamBit) {
        for (unsigned i = 0; i < 8; ++i) param_[((address & 0x3fff) + i) & 0x3fff] = beat[i];
      } else {
        for (unsigned i = 0; i < kBeat; ++i) spad_[(address + i) & 0xfffff] = beat[i];
      }
    }
    if (dut_->spr_req_valid && dut_->spr_req_ready) {
      uint64_t due = now + kSpadLatency;
      if (random_.chance(spad_extra_chance))
        due += spad_extra_min + random_.below(spad_extra_max - spad_extra_min + 1);
      if (!spad_reads_.empty()) due = std::max(due, spad_reads_.back().first + 1);
      spad_reads_.push_back({due, dut_->spr_req_addr});
    }
    if (!spad_reads_.empty() && spad_reads_.front().first <= now) {
      spad_reads_.pop_front();
      if (spad_dropped_ > 0) {
        --spad_dropped_;
        if (!abort) ++late_drops_;
      } else {
        ++returned_beats_;
      }
    }
  }

  uint8_t spad_byte(uint32_t address) const {
    if (address & kParamBit) return param_[address & 0x3fff];
    return spad_[address & 0xfffff];
  }

  void observe_commands() {
    // acceptance
    if (dut_->ld_valid && dut_->ld_ready) {
      if (log_bus_) ld_accepts_.push_back(cycle());
      loads_active_.push_back(loads_.front());
      loads_.pop_front();
    }
    if (dut_->st_valid && dut_->st_ready) {
      // the data is taken now, so later scratchpad changes do not matter
      LoadCommand command = stores_.front();
      std::vector<uint8_t> image;
      for (uint32_t row = 0; row < command.rows; ++row)
        for (uint32_t byte = 0; byte < command.row_bytes; ++byte) {
          uint8_t value = spad_byte(command.spad + row * command.spad_stride + byte);
          image.push_back(value);
          write_image_[command.mem + uint64_t(row) * command.mem_stride + byte] = value;
        }
      stores_active_.push_back({command, image});
      stores_.pop_front();
      if (log_bus_) st_accepts_.push_back(cycle());
      uint64_t before = store_read_beats_.empty() ? store_beats_released_
                                                  : store_read_beats_.back().first;
      store_read_beats_.push_back({before + uint64_t(command.rows) * (command.row_bytes / kBeat),
                                   command});
    }

    // the scratchpad range of the oldest store is released once its last beat is read
    if (dut_->st_read_done) {
      if (store_read_beats_.empty()) {
        report_->fail("st_read_done with no store at cycle %" PRIu64, cycle());
      } else {
        auto released = store_read_beats_.front();
        store_read_beats_.pop_front();
        report_->check(returned_beats_ == released.first,
                       "st_read_done at cycle %" PRIu64 " after %" PRIu64
                       " scratchpad beats, expected %" PRIu64,
                       cycle(), returned_beats_, released.first);
        store_beats_released_ = released.first;
        ++store_reads_done_;
        if (scramble_released) {
          const LoadCommand& command = released.second;
          for (uint32_t row = 0; row < command.rows; ++row)
            for (uint32_t byte = 0; byte < command.row_bytes; ++byte)
              spad_[(command.spad + row * command.spad_stride + byte) & 0xfffff] =
                  static_cast<uint8_t>(random_.next());
        }
      }
    }
    if (dut_->wt_valid && dut_->wt_ready) {
      weights_active_.push_back(weights_.front());
      weights_.pop_front();
    }
    if (dut_->dq_req_valid && dut_->dq_req_ready) {
      dq_active_.push_back({dq_queue_.front(), 0});
      dq_queue_.pop_front();
    }
    if (dut_->pf_req_valid && dut_->pf_req_ready) {
      pf_active_.push_back({pf_queue_.front(), 0});
      pf_queue_.pop_front();
    }
    if (dut_->rec_valid && dut_->rec_ready) {
      for (unsigned i = 0; i < kBeat; ++i)
        write_image_[records_.front().address + i] = records_.front().data[i];
      records_active_.push_back(records_.front());
      records_.pop_front();
    }

    // completions
    if (dut_->ld_done) {
      if (loads_active_.empty()) {
        report_->fail("ld_done with no load at cycle %" PRIu64, cycle());
      } else {
        const LoadCommand& command = loads_active_.front();
        check_load_acks(command);
        if (check_data_) {
          unsigned wrong = 0;
          for (uint32_t row = 0; row < command.rows; ++row)
            for (uint32_t byte = 0; byte < command.row_bytes; ++byte) {
              uint8_t want = memory_.get(command.mem + uint64_t(row) * command.mem_stride + byte);
              uint8_t got = spad_byte(command.spad + row * command.spad_stride + byte);
              if (want != got && wrong++ == 0)
                report_->fail("load 0x%" PRIx64 " row %u byte %u: got 0x%02x, expected 0x%02x",
                              command.mem, row, byte, got, want);
            }
          report_->check(wrong == 0, "load data");
        }
        loads_active_.pop_front();
        ++loads_done_;
      }
    }
    if (dut_->st_done) {
      // an error response is posted before any later completion and before its own store's
      for (const auto& entry : unposted_) {
        bool own = !stores_active_.empty() && store_covers(stores_active_.front().first, entry.first);
        report_->check(entry.second == cycle() && !own,
                       "st_done at cycle %" PRIu64 " before the event of the error response at 0x%010" PRIx64,
                       cycle(), entry.first);
      }
      if (stores_active_.empty()) {
        report_->fail("st_done with no store at cycle %" PRIu64, cycle());
      } else {
        report_->check(store_read_beats_.size() < stores_active_.size(),
                       "st_done at cycle %" PRIu64 " before the store's st_read_done", cycle());
        auto& entry = stores_active_.front();
        const LoadCommand& command = entry.first;
        if (check_data_) {
          unsigned wrong = 0;
          size_t index = 0;
          for (uint32_t row = 0; row < command.rows; ++row)
            for (uint32_t byte = 0; byte < command.row_bytes; ++byte, ++index) {
              uint8_t got = memory_.get(command.mem + uint64_t(row) * command.mem_stride + byte);
              if (got != entry.second[index] && wrong++ == 0)
                report_->fail("store 0x%" PRIx64 " row %u byte %u: got 0x%02x, expected 0x%02x",
                              command.mem, row, byte, got, entry.second[index]);
            }
          report_->check(wrong == 0, "store data");
        }
        stores_active_.pop_front();
        ++stores_done_;
      }
    }
    if (dut_->wt_block_ok) {
      if (weights_active_.empty()) {
        report_->fail("wt_block_ok with no weight command");
      } else {
        WeightCommand& command = weights_active_.front();
        while (block_index_ < command.blocks && command.fault[block_index_] != 0) ++block_index_;
        if (block_index_ >= command.blocks) {
          report_->fail("wt_block_ok for a failing block");
        } else {
          {
            unsigned wrong = 0;
            uint32_t base = command.spad + block_index_ * command.payload;
            uint64_t source = command.mem + uint64_t(block_index_) * (command.payload + 32) + 32;
            for (uint32_t byte = 0; byte < command.payload; ++byte)
              if (spad_byte(base + byte) != memory_.get(source + byte)) ++wrong;
            report_->check(wrong == 0, "weight block %u payload not in the scratchpad at its pulse",
                           block_index_);
          check_block_acks(base, command.payload);
          }
          ++block_index_;
          ++blocks_ok_;
        }
      }
    }
    if (dut_->wt_done) {
      if (weights_active_.empty()) {
        report_->fail("wt_done with no weight command");
      } else {
        WeightCommand& command = weights_active_.front();
        while (block_index_ < command.blocks && command.fault[block_index_] != 0) ++block_index_;
        if (check_data_)
          report_->check(block_index_ == command.blocks, "wt_done after %u of %u blocks",
                         block_index_, command.blocks);
        check_weight_acks(command);
        weights_active_.pop_front();
        block_index_ = 0;
        ++weights_done_;
      }
    }
    check_fetch(dut_->dq_rsp_valid, dut_->dq_rsp_data, dut_->dq_rsp_last, dut_->dq_rsp_err,
                dq_active_, "dq");
    check_fetch(dut_->pf_rsp_valid, dut_->pf_rsp_data, dut_->pf_rsp_last, dut_->pf_rsp_err,
                pf_active_, "pf");
    report_->check(dut_->rec_done || !dut_->rec_timeout, "rec_timeout without rec_done at cycle %" PRIu64,
                   cycle());
    if (dut_->rec_done && dut_->rec_timeout) {
      if (records_active_.empty()) {
        report_->fail("rec_timeout with no record");
      } else {
        check_record_timeout(records_active_.front().address);
        records_active_.pop_front();
        ++records_timed_out_;
      }
    } else if (dut_->rec_done) {
      if (records_active_.empty() || expected_record_err_.empty()) {
        report_->fail("rec_done with no record");
      } else {
        int resp = expected_record_err_.front();
        expected_record_err_.pop_front();
        report_->check(dut_->rec_err == (resp != kOkay), "rec_err %u for response %d",
                       dut_->rec_err, resp);
        const RecordRequest& request = records_active_.front();
        if (check_data_) {
          unsigned wrong = 0;
          for (unsigned i = 0; i < kBeat; ++i)
            if (memory_.get(request.address + i) != request.data[i]) ++wrong;
          report_->check(wrong == 0, "completion record data");
        }
        records_active_.pop_front();
        ++records_done_;
      }
    }
  }

  // every write of the load must have been acknowledged in an earlier cycle;
  // an acknowledgement of this cycle is counted already, so it is left out
  void check_load_acks(const LoadCommand& command) {
    uint64_t acked = writes_acked_ - (dut_->spw_wack ? 1 : 0);
    uint64_t last = 0;
    uint64_t last_cycle = 0;
    bool param = command.spad & kParamBit;
    for (uint32_t row = 0; row < command.rows; ++row)
      for (uint32_t beat = 0; beat < command.row_bytes / kBeat; ++beat)
        for (unsigned word = 0; word < (param ? 4u : 1u); ++word) {
          uint32_t address = command.spad + row * command.spad_stride + beat * kBeat + 8 * word;
          auto found = last_write_.find(address);
          if (found != last_write_.end() && found->second.first > last) {
            last = found->second.first;
            last_cycle = found->second.second;
          }
        }
    report_->check(last <= acked,
                   "ld_done at cycle %" PRIu64 " before the acknowledgement of write %" PRIu64
                   " (%" PRIu64 " acknowledged)",
                   cycle(), last, acked);
    if (last != 0 && cycle() > last_cycle + 8) ++loads_late_ack_;
  }

  // every write of a passing weight block is acknowledged before its pulse
  void check_block_acks(uint32_t base, uint32_t payload) {
    uint64_t acked = writes_acked_ - (dut_->spw_wack ? 1 : 0);
    uint64_t last = 0;
    uint64_t last_cycle = 0;
    for (uint32_t beat = 0; beat < payload / kBeat; ++beat) {
      auto found = last_write_.find(base + beat * kBeat);
      if (found != last_write_.end() && found->second.first > last) {
        last = found->second.first;
        last_cycle = found->second.second;
      }
    }
    report_->check(last != 0, "weight block at 0x%x has no scratchpad write", base);
    report_->check(last <= acked,
                   "wt_block_ok at cycle %" PRIu64 " before the acknowledgement of write %" PRIu64
                   " (%" PRIu64 " acknowledged)",
                   cycle(), last, acked);
    if (last != 0 && cycle() > last_cycle + 8) ++blocks_late_ack_;
  }

  // every write of a weight load is acknowledged before its done, failing
  // blocks included
  void check_weight_acks(const WeightCommand& command) {
    uint64_t acked = writes_acked_ - (dut_->spw_wack ? 1 : 0);
    uint64_t last = 0;
    for (uint32_t beat = 0; beat < command.blocks * (command.payload / kBeat); ++beat) {
      auto found = last_write_.find(command.spad + beat * kBeat);
      if (found != last_write_.end()) last = std::max(last, found->second.first);
    }
    report_->check(last <= acked,
                   "wt_done at cycle %" PRIu64 " before the acknowledgement of write %" PRIu64
                   " (%" PRIu64 " acknowledged)",
                   cycle(), last, acked);
  }

  void check_fetch(bool valid, const VlWide<8>& data, bool last, bool err,
                   std::deque<std::pair<FetchRequest, unsigned>>& active, const char* port) {
    if (!valid) return;
    ++fetch_beats_;
    if (active.empty()) {
      report_->fail("%s response with no request at cycle %" PRIu64, port, cycle());
      return;
    }
    auto& entry = active.front();
    const FetchRequest& request = entry.first;
    unsigned beat = entry.second;
    auto plan = fetch_plan_.find(request.address);
    bool want_err = true;
    auto partial = withheld_partial_.find(request.address);
    if (plan != fetch_plan_.end() && !fetch_timed_out_.count(request.address) &&
        !withheld_all_.count(request.address))
      want_err = plan->second[beat] != kOkay;
    if (plan != fetch_plan_.end() && partial != withheld_partial_.end())
      want_err = beat >= partial->second || plan->second[beat] != kOkay;
    report_->check(err == want_err, "%s beat %u of 0x%" PRIx64 ": err %d, expected %d", port, beat,
                   request.address, err, want_err);
    if (!err) {
      Beat got = get_beat(data);
      report_->check(got == memory_.beat(request.address + beat * kBeat), "%s beat %u data", port,
                     beat);
    }
    report_->check(last == (beat + 1 == request.beats), "%s last flag on beat %u of %u", port,
                   beat, request.beats);
    if (++entry.second == request.beats) active.pop_front();
  }

  // a record without a response in time completes as failed when it is
  // orphaned, and its late response is dropped
  void check_record_timeout(uint64_t address) {
    report_->check(dut_->rec_err, "rec_timeout without rec_err at cycle %" PRIu64, cycle());
    uint64_t issued = ~0ull;
    for (auto& burst : aw_order_)
      if (burst.id == kIdRecord && burst.address == address && !burst.before_reset && !burst.orphan) {
        issued = burst.issued_at;
        burst.orphan = true;
      }
    for (auto& response : bresp_[kIdRecord])
      if (response.address == address && !response.orphan) {
        issued = response.issued_at;
        response.orphan = true;
      }
    if (issued == ~0ull) {
      report_->fail("rec_timeout at cycle %" PRIu64 " for a record with no write outstanding",
                    cycle());
      return;
    }
    // the time-out event of the record follows, and is checked as any other
    lost_records_.insert(address);
    uint64_t age = cycle() - issued;
    report_->check(timeout != 0 && age >= timeout && (ev_hold_chance || ev_block || age <= timeout + 64),
                   "record at 0x%010" PRIx64 " completed as timed out %" PRIu64
                   " cycles after its address, time-out %u",
                   address, age, timeout);
    record_timeout_ages_.push_back(age);
  }

  void observe_events() {
    // an event stays unchanged until it is taken, and the unit is not idle meanwhile
    bool was_waiting = ev_waiting_;
    if (ev_waiting_) {
      report_->check(dut_->ev_valid && dut_->ev_code == ev_held_.code &&
                         dut_->ev_addr == ev_held_.address,
                     "event 0x%02x at 0x%010" PRIx64 " changed before it was taken at cycle %" PRIu64,
                     ev_held_.code, ev_held_.address, cycle());
    }
    ev_waiting_ = dut_->ev_valid && !dut_->ev_ready;
    if (!dut_->ev_valid) return;
    report_->check(!dut_->idle, "idle with an event held at cycle %" PRIu64, cycle());
    ev_held_ = Event{dut_->ev_code, dut_->ev_addr};
    if (!dut_->ev_ready) return;
    report_->check(dut_->ev_unit == kUnitDma, "event unit %u", dut_->ev_unit);
    Event event{dut_->ev_code, dut_->ev_addr};
    if (was_waiting) ++events_held_;
    event_log_.push_back({cycle(), event});
    events_.push_back(event);
    if (event.code == kEvWrSlverr || event.code == kEvWrDecerr) {
      auto found = unposted_.find(event.address);
      if (found != unposted_.end()) unposted_.erase(found);
    }
    if (event.code == kEvTimeout) {
      ++orphans_seen_;
      timed_out_.insert(event.address);
      // any transaction may time out once it is old enough, not only a withheld one
      uint64_t issued = ~0ull;
      for (auto& entry : reads_)
        for (auto& burst : entry.second)
          if (burst.address == event.address && !burst.orphan) issued = burst.issued_at;
      for (auto& burst : aw_order_)
        if (burst.address == event.address) issued = burst.issued_at;
      for (auto& entry : bresp_)
        for (auto& response : entry.second)
          if (response.address == event.address &&
              (!response.orphan || lost_records_.count(event.address)))
            issued = response.issued_at;
      lost_records_.erase(event.address);
      // a response that came after the time-out may be on the bus before the event
      auto finished = finished_.find(event.address);
      if (issued == ~0ull && finished != finished_.end() && finished->second.second + 8 >= cycle())
        issued = finished->second.first;
      if (issued == ~0ull) {
        report_->fail("time-out at 0x%010" PRIx64 " of no outstanding transaction", event.address);
      } else {
        uint64_t age = cycle() - issued;
        // a held event may wait in the queue for the error manager
        report_->check(age >= timeout && (ev_hold_chance || ev_block || age <= timeout + 64),
                       "time-out at 0x%010" PRIx64 " after %" PRIu64 " cycles", event.address, age);
        timeout_ages_.push_back(age);
        if (!expected_.count(event)) expected_.insert(event);
      }
      // the transaction is an orphan from now on
      for (auto& entry : reads_)
        for (auto& burst : entry.second)
          if (burst.address == event.address && !burst.orphan) {
            burst.orphan = true;
            if (burst.id == kIdFetch) fetch_timed_out_.insert(burst.address);
          }
      for (auto& entry : bresp_)
        for (auto& response : entry.second)
          if (response.address == event.address) response.orphan = true;
      for (auto& burst : aw_order_)
        if (burst.address == event.address) burst.orphan = true;
    }
  }

  void after_tick() {}

  VerilatedContext* context_;
  Vsmn_dma* dut_;
  Report* report_;
  Bench<Vsmn_dma> bench_;
  Random random_;
  Memory memory_;
  std::vector<uint8_t> spad_;
  std::vector<uint8_t> param_;
  std::set<uint32_t> poison_;
  std::deque<std::pair<uint64_t, uint32_t>> spad_reads_;
  size_t spad_dropped_ = 0;
  uint64_t late_drops_ = 0;
  static constexpr size_t kWackMax = 8;
  std::deque<uint64_t> wack_due_;
  // number and cycle of the last write to each scratchpad address
  std::map<uint32_t, std::pair<uint64_t, uint64_t>> last_write_;
  uint64_t writes_made_ = 0;
  uint64_t writes_acked_ = 0;
  uint64_t loads_late_ack_ = 0;
  uint64_t blocks_late_ack_ = 0;
  unsigned sweep_left_ = 0;

  std::map<unsigned, std::deque<ReadBurst>> reads_;
  std::map<unsigned, std::deque<WriteResponse>> bresp_;
  std::deque<WriteBurst> aw_order_;
  std::deque<bool> aw_pending_orphan_;
  bool r_valid_ = false;
  unsigned r_id_ = 0;
  bool b_valid_ = false;
  unsigned b_id_ = 0;
  bool ar_presented_ = false;
  bool aw_presented_ = false;
  bool ar_cancelled_ = false;
  bool aw_cancelled_ = false;
  bool last_gate_ = true;
  bool last_abort_ = false;
  unsigned reads_out_ = 0;
  unsigned writes_out_ = 0;
  unsigned max_reads_ = 0;
  unsigned max_writes_ = 0;
  uint64_t r_beats_ = 0;
  uint64_t w_beats_ = 0;
  int withhold_read_id_ = -1;
  bool withhold_from_address_ = false;
  bool withhold_times_out_ = true;
  int withhold_write_id_ = -1;
  uint64_t withhold_delay_ = 0;
  uint64_t withheld_read_ = ~0ull;
  std::map<uint64_t, std::vector<int>> fetch_plan_;
  std::unordered_map<uint64_t, uint8_t> write_image_;
  std::set<uint64_t> fetch_timed_out_;
  std::set<uint64_t> withheld_all_;
  std::map<uint64_t, unsigned> withheld_partial_;
  unsigned withhold_after_ = 0;
  std::set<uint64_t> timed_out_;
  uint64_t withheld_address_ = ~0ull;
  std::deque<int> expected_record_err_;
  std::set<uint64_t> lost_records_;
  std::map<uint64_t, std::pair<uint64_t, uint64_t>> finished_;

  std::deque<LoadCommand> loads_;
  std::deque<LoadCommand> loads_active_;
  std::deque<LoadCommand> stores_;
  std::deque<std::pair<LoadCommand, std::vector<uint8_t>>> stores_active_;
  std::deque<WeightCommand> weights_;
  std::deque<WeightCommand> weights_active_;
  unsigned block_index_ = 0;
  std::deque<FetchRequest> dq_queue_;
  std::deque<FetchRequest> pf_queue_;
  std::deque<std::pair<FetchRequest, unsigned>> dq_active_;
  std::deque<std::pair<FetchRequest, unsigned>> pf_active_;
  std::deque<RecordRequest> records_;
  std::deque<RecordRequest> records_active_;
  uint64_t loads_done_ = 0;
  uint64_t stores_done_ = 0;
  uint64_t blocks_ok_ = 0;
  uint64_t weights_done_ = 0;
  uint64_t fetch_beats_ = 0;
  uint64_t records_done_ = 0;
  uint64_t records_timed_out_ = 0;
  unsigned orphans_seen_ = 0;
  std::vector<Event> events_;
  std::multiset<Event> expected_;
  std::multimap<uint64_t, uint64_t> unposted_;
  unsigned ev_hold_left_ = 0;
  bool ev_waiting_ = false;
  Event ev_held_{0, 0};
  uint64_t events_held_ = 0;
  std::vector<std::pair<uint64_t, Event>> event_log_;
  uint64_t error_pairs_ = 0;
  std::deque<std::pair<uint64_t, LoadCommand>> store_read_beats_;
  uint64_t returned_beats_ = 0;
  uint64_t store_beats_released_ = 0;
  uint64_t store_reads_done_ = 0;
  bool log_bus_ = false;
  std::vector<Issue> ar_log_;
  std::vector<Issue> aw_log_;
  std::vector<uint64_t> ld_accepts_;
  std::vector<uint64_t> st_accepts_;

 public:
  std::vector<uint64_t> timeout_ages_;
  std::vector<uint64_t> record_timeout_ages_;

 public:
  bool check_data_ = true;
  void poison(uint32_t address) { poison_.insert(address & ~31u); }
  std::set<uint64_t> forbidden_writes_;
  void clear_poison() { poison_.clear(); }
};

// random shapes

uint64_t align(uint64_t value) { return value & ~uint64_t(31); }

class Shapes {
 public:
  explicit Shapes(Random& random) : random_(random) {}

  // activation transfers use their own memory and scratchpad windows
  LoadCommand transfer(uint64_t mem_base, uint32_t spad_base, uint32_t spad_size,
                       uint32_t& spad_next) {
    LoadCommand command;
    command.row_bytes = 32 * (1 + random_.below(random_.chance(30) ? 160 : 24));
    command.rows = 1 + random_.below(6);
    command.mem_stride = command.row_bytes + 32 * random_.below(200);
    command.spad_stride = command.row_bytes + 32 * random_.below(4);
    uint32_t span = command.spad_stride * command.rows;
    if (spad_next + span > spad_size) spad_next = 0;
    command.spad = spad_base + spad_next;
    spad_next += span;
    // start close below a 4 KiB boundary now and then
    uint64_t offset = align(random_.next() % 0x400000);
    if (random_.chance(40)) offset = (offset | 0xfff) - 32 * random_.below(4) - 31;
    command.mem = mem_base + align(offset);
    return command;
  }

  LoadCommand parameter(uint64_t mem_base, uint32_t& param_next) {
    LoadCommand command;
    command.row_bytes = 32 * (1 + random_.below(8));
    command.rows = 1 + random_.below(3);
    command.mem_stride = command.row_bytes + 32 * random_.below(130);
    command.spad_stride = command.row_bytes;
    uint32_t span = command.row_bytes * command.rows;
    if (param_next + span > 16384) param_next = 0;
    command.spad = kParamBit | param_next;
    param_next += span;
    command.mem = mem_base + align(random_.next() % 0x100000);
    return command;
  }

 private:
  Random& random_;
};

// weight blocks laid into memory, headers and zlib crc included
WeightCommand make_weights(Harness& harness, uint64_t mem, uint32_t spad, unsigned blocks,
                           uint32_t payload, uint16_t tag, unsigned fault_percent,
                           int only_fault = 0) {
  Random& random = harness.random();
  // the block index runs on from the command's first block and wraps at 16 bits
  uint16_t first_block = random.chance(20) ? static_cast<uint16_t>(0x10000 - random.below(4))
                                           : static_cast<uint16_t>(random.below(64));
  WeightCommand command{mem, spad, payload, blocks, tag, first_block, {}};
  for (unsigned block = 0; block < blocks; ++block) {
    uint64_t header = mem + uint64_t(block) * (payload + 32);
    std::vector<uint8_t> bytes(payload);
    for (auto& byte : bytes) byte = static_cast<uint8_t>(random.next());
    uint32_t crc = crc32(0L, Z_NULL, 0);
    crc = crc32(crc, bytes.data(), bytes.size());
    uint32_t length = payload;
    uint32_t tag_word = (uint32_t(tag) << 16) | static_cast<uint16_t>(first_block + block);
    int fault = random.chance(fault_percent) ? (only_fault ? only_fault : 1 + random.below(3)) : 0;
    if (fault == 2) tag_word ^= 1u << random.below(32);
    if (fault == 3) length += 32 * (1 + random.below(4));
    uint32_t words[8] = {length, tag_word, crc, 0, 0, 0, 0, 0};
    for (unsigned i = 3; i < 8; ++i) words[i] = static_cast<uint32_t>(random.next());
    for (unsigned word = 0; word < 8; ++word)
      for (unsigned byte = 0; byte < 4; ++byte)
        harness.memory().set(header + 4 * word + byte, static_cast<uint8_t>(words[word] >> (8 * byte)));
    if (fault == 1) bytes[random.below(payload)] ^= static_cast<uint8_t>(1u << random.below(8));
    for (uint32_t byte = 0; byte < payload; ++byte)
      harness.memory().set(header + 32 + byte, bytes[byte]);
    command.fault.push_back(fault);
    if (fault == 1) harness.expected_events().insert({kEvCrc, header});
    if (fault >= 2) harness.expected_events().insert({kEvTag, header});
  }
  return command;
}

FetchRequest make_fetch(Random& random, bool program, uint64_t base) {
  static uint64_t page = 0;
  FetchRequest request;
  request.program = program;
  request.beats = 1 + random.below(8);
  uint64_t address = base + (page++ << 12) + align(random.next() % 4096);
  // a fetch never crosses 4 KiB
  if ((address & 0xfff) + request.beats * kBeat > 4096) address = (address & ~0xfffull) + 4096 - request.beats * kBeat;
  request.address = address;
  return request;
}

constexpr uint64_t kLoadBase = 0x10'0000'0000ull;
constexpr uint64_t kStoreBase = 0x20'0000'0000ull;

// every store gets memory of its own, so each write burst has one expected image
uint64_t store_base() {
  static uint64_t next = 0;
  return kStoreBase + 0x1000000ull * next++;
}
constexpr uint64_t kWeightBase = 0x30'0000'0000ull;
constexpr uint64_t kFetchBase = 0x40'0000'0000ull;
constexpr uint64_t kRecordBase = 0x50'0000'0000ull;
constexpr uint64_t kParamSource = 0x60'0000'0000ull;
constexpr uint32_t kLoadSpad = 0x40000;
constexpr uint32_t kStoreSpad = 0x80000;
constexpr uint32_t kWeightSpad = 0x00000;

RecordRequest make_record(Random& random) {
  RecordRequest request;
  request.address = kRecordBase + 32 * random.below(1u << 20);
  for (auto& byte : request.data) byte = static_cast<uint8_t>(random.next());
  return request;
}

// scenarios

void mixed_traffic(Harness& harness, unsigned loads, unsigned stores, unsigned weights,
                   unsigned fetches, unsigned records, unsigned fault_percent) {
  Random& random = harness.random();
  Shapes shapes(random);
  uint32_t load_next = 0;
  uint32_t store_next = 0;
  uint32_t param_next = 0;
  for (unsigned i = 0; i < loads; ++i) {
    if (random.chance(20))
      harness.load(shapes.parameter(kParamSource, param_next));
    else
      harness.load(shapes.transfer(kLoadBase, kLoadSpad, 0x40000, load_next));
  }
  for (unsigned i = 0; i < stores; ++i) {
    LoadCommand command = shapes.transfer(store_base(), kStoreSpad, 0x40000, store_next);
    harness.store(command);
  }
  uint64_t weight_mem = kWeightBase;
  uint32_t weight_spad = 0;
  for (unsigned i = 0; i < weights; ++i) {
    unsigned blocks = 1 + random.below(5);
    uint32_t payload = 32 * (1 + random.below(random.chance(30) ? 140 : 12));
    if (weight_spad + blocks * payload > 0x40000) weight_spad = 0;
    harness.weight(make_weights(harness, weight_mem, kWeightSpad + weight_spad, blocks, payload,
                                static_cast<uint16_t>(random.next()), fault_percent));
    weight_mem += uint64_t(blocks) * (payload + 32) + 32 * random.below(64);
    weight_spad += blocks * payload;
  }
  for (unsigned i = 0; i < fetches; ++i) harness.fetch(make_fetch(random, random.chance(50), kFetchBase));
  for (unsigned i = 0; i < records; ++i) harness.record(make_record(random));
}

bool drain(Harness& harness, uint64_t limit) {
  return harness.wait([&] { return harness.quiet() && harness.idle(); }, limit, "drain to idle");
}

void gate_closed_records(Harness& harness);

void test_load(Harness& harness) {
  mixed_traffic(harness, 60, 0, 0, 60, 0, 0);
  drain(harness, 400000);
  harness.report().check(harness.loads_done() == 60, "loads done %" PRIu64, harness.loads_done());
  harness.finish_checks();
}

void test_store(Harness& harness) {
  Random& random = harness.random();
  mixed_traffic(harness, 0, 50, 0, 0, 20, 0);
  // the gate closes and opens at random, records still go out
  for (unsigned i = 0; i < 4000 && harness.running() && !harness.quiet(); ++i) {
    if (random.chance(2)) harness.gate_open = !harness.gate_open;
    harness.step();
  }
  harness.gate_open = true;
  drain(harness, 400000);
  gate_closed_records(harness);
  harness.report().check(harness.stores_done() == 51, "stores done %" PRIu64, harness.stores_done());
  harness.report().check(harness.records_done() == 23, "records done %" PRIu64,
                         harness.records_done());
  harness.finish_checks();
}

// the completion record passes a closed gate, a store does not
void gate_closed_records(Harness& harness) {
  Random& random = harness.random();
  Shapes shapes(random);
  uint32_t store_next = 0;
  harness.gate_open = false;
  uint64_t stores = harness.stores_done();
  uint64_t records = harness.records_done();
  harness.store(shapes.transfer(store_base(), kStoreSpad, 0x40000, store_next));
  for (int i = 0; i < 3; ++i) harness.record(make_record(random));
  harness.wait([&] { return harness.records_done() == records + 3; }, 5000,
               "records with the gate closed");
  harness.run(500);
  harness.report().check(harness.stores_done() == stores, "store completed with the gate closed");
  harness.gate_open = true;
  drain(harness, 20000);
  harness.report().check(harness.stores_done() == stores + 1, "store after the gate opened");
}

// a poisoned scratchpad word keeps its burst off the bus until the abort drops it
void test_poison(Harness& harness) {
  Random& random = harness.random();
  Shapes shapes(random);
  uint32_t store_next = 0;
  for (unsigned round = 0; round < 3 && harness.running(); ++round) {
    std::vector<LoadCommand> commands;
    for (unsigned i = 0; i < 5; ++i)
      commands.push_back(
          shapes.transfer(store_base(), kStoreSpad, 0x40000, store_next));
    unsigned victim = 1 + random.below(4);
    const LoadCommand& bad = commands[victim];
    unsigned row = random.below(bad.rows);
    unsigned beat = random.below(bad.row_bytes / kBeat);
    harness.poison(bad.spad + row * bad.spad_stride + beat * kBeat);
    // the burst that holds the poisoned beat never goes out
    uint64_t row_mem = bad.mem + uint64_t(row) * bad.mem_stride;
    uint64_t burst = row_mem;
    for (uint64_t address = row_mem; address < row_mem + beat * kBeat + kBeat;) {
      uint64_t to_page = (4096 - (address & 0xfff)) / kBeat;
      uint64_t left = (row_mem + bad.row_bytes - address) / kBeat;
      uint64_t beats = std::min<uint64_t>({8, to_page, left});
      burst = address;
      address += beats * kBeat;
    }
    harness.forbidden_writes_.insert(burst);
    uint64_t before = harness.stores_done();
    for (auto& command : commands) harness.store(command);
    harness.run(6000);
    harness.report().check(harness.stores_done() == before + victim, "%" PRIu64
                           " stores done before the poisoned one, expected %u",
                           harness.stores_done() - before, victim);
    harness.abort = true;
    harness.gate_open = false;
    harness.wait([&] { return harness.idle(); }, 20000, "idle after poison");
    harness.report().check(harness.writes_out() == 0, "%u writes outstanding at idle",
                           harness.writes_out());
    harness.abort = false;
    harness.gate_open = true;
    harness.engine_reset();
    harness.clear_poison();
  }
  // the unit is clean again
  mixed_traffic(harness, 5, 10, 0, 0, 2, 0);
  drain(harness, 100000);
  harness.finish_checks();
}

void test_weight(Harness& harness) {
  mixed_traffic(harness, 0, 0, 24, 0, 0, 25);
  drain(harness, 400000);
  harness.report().check(harness.blocks_ok() > 0, "no block passed");
  harness.finish_checks();
}

// long latency and no stalls: the port keeps one beat per cycle in each
// direction at 200 cycles, and both directions reach 32 in flight at 300
void test_outstanding(Harness& harness) {
  harness.spad_ready = 100;
  const unsigned latencies[2] = {200, 300};
  for (unsigned pass = 0; pass < 2 && harness.running(); ++pass) {
    harness.slave = SlaveConfig{latencies[pass], latencies[pass], 0, 0, 0, 0};
    harness.load(LoadCommand{kLoadBase, kLoadSpad, 4096, 48, 4096, 4096});
    harness.store(LoadCommand{store_base(), kStoreSpad, 4096, 48, 4096, 4096});
    if (pass == 1) {
      // a second identifier in each direction, so the shared limit is what holds
      harness.weight(make_weights(harness, kWeightBase, kWeightSpad, 8, 4096, 0x5a5a, 0));
      for (unsigned i = 0; i < 8; ++i) harness.record(make_record(harness.random()));
    }
    harness.run(400);
    uint64_t start = harness.cycle();
    uint64_t r_start = harness.r_beats();
    uint64_t w_start = harness.w_beats();
    harness.run(4000);
    double cycles = double(harness.cycle() - start);
    double r_rate = double(harness.r_beats() - r_start) / cycles;
    double w_rate = double(harness.w_beats() - w_start) / cycles;
    std::printf("latency %u: read beats per cycle %.3f, write beats per cycle %.3f\n",
                latencies[pass], r_rate, w_rate);
    if (pass == 0) {
      harness.report().check(r_rate >= 0.97, "read rate %.3f beats per cycle", r_rate);
      harness.report().check(w_rate >= 0.97, "write rate %.3f beats per cycle", w_rate);
    }
    drain(harness, 100000);
  }
  harness.report().check(harness.max_reads() == kMaxOutstanding, "peak reads %u", harness.max_reads());
  harness.report().check(harness.max_writes() == kMaxOutstanding, "peak writes %u",
                         harness.max_writes());
  harness.finish_checks();
}

// error responses, then an abort in mid-traffic with late errors on last beats
void test_errors(Harness& harness) {
  harness.slave.read_error = 3;
  harness.slave.write_error = 10;
  harness.check_data_ = false;
  mixed_traffic(harness, 30, 20, 8, 40, 10, 0);
  drain(harness, 400000);
  harness.finish_checks();
  harness.report().check(harness.events().size() > 0, "no error was raised");

  // abort under traffic
  for (unsigned round = 0; round < 3 && harness.running(); ++round) {
    harness.slave.read_error = 0;
    harness.slave.write_error = 0;
    harness.slave.late_error_last = 60;
    mixed_traffic(harness, 20, 15, 6, 10, 4, 0);
    harness.run(800 + harness.random().below(1500));
    harness.abort = true;
    harness.gate_open = false;
    harness.wait([&] { return harness.idle(); }, 20000, "idle during abort");
    harness.report().check(harness.reads_out() == 0 && harness.writes_out() == 0,
                           "%u reads and %u writes outstanding at idle", harness.reads_out(),
                           harness.writes_out());
    // the drained engine is reset before the abort is released
    harness.engine_reset();
    harness.abort = false;
    harness.gate_open = true;
    harness.slave.late_error_last = 0;
  }

  // clean traffic after the aborts is exact again
  harness.check_data_ = true;
  mixed_traffic(harness, 15, 10, 4, 10, 4, 0);
  drain(harness, 400000);
  harness.finish_checks();
}

// responses withheld past the time-out, orphans, and an engine reset
void test_timeout(Harness& harness) {
  Random& random = harness.random();
  Shapes shapes(random);
  uint32_t load_next = 0;
  uint32_t store_next = 0;
  harness.timeout = 600;
  harness.slave.latency_max = 100;

  // a load response that comes late; the loads behind it time out as well
  harness.withhold_read(kIdLoad, 3000);
  for (int i = 0; i < 4; ++i) harness.load(shapes.transfer(kLoadBase, kLoadSpad, 0x40000, load_next));
  harness.wait([&] { return harness.withheld_timed_out(); }, 5000, "load time-out");
  harness.abort = true;
  harness.wait([&] { return harness.idle(); }, 5000, "idle with a load orphan");
  harness.engine_reset();
  harness.abort = false;
  // a new load waits behind the orphan, then lands
  harness.load(shapes.transfer(kLoadBase, kLoadSpad, 0x40000, load_next));
  drain(harness, 20000);
  harness.report().check(!harness.orphans_pending(), "load orphan still pending");

  // a weight block whose data comes late, then a clean weight command
  harness.withhold_read(kIdWeight, 2500);
  harness.weight(make_weights(harness, kWeightBase, kWeightSpad, 3, 512, 0x1234, 0));
  harness.wait([&] { return harness.withheld_timed_out(); }, 5000, "weight time-out");
  harness.abort = true;
  harness.wait([&] { return harness.idle(); }, 5000, "idle with a weight orphan");
  harness.engine_reset();
  harness.abort = false;
  uint64_t blocks = harness.blocks_ok();
  harness.weight(make_weights(harness, kWeightBase + 0x100000, kWeightSpad, 3, 512, 0x4321, 0));
  drain(harness, 20000);
  harness.report().check(harness.blocks_ok() == blocks + 3, "weight blocks after the orphan");

  // a fetch that times out returns error beats at once
  harness.withhold_read(kIdFetch, 2500);
  harness.fetch(make_fetch(random, false, kFetchBase));
  harness.wait([&] { return harness.withheld_timed_out(); }, 5000, "fetch time-out");
  harness.wait([&] { return harness.quiet(); }, 20, "fetch error beats");
  harness.fetch(make_fetch(random, true, kFetchBase));
  drain(harness, 20000);
  harness.report().check(!harness.orphans_pending(), "fetch orphan still pending");

  // a fetch that stops in mid-burst gets only its missing beats as errors
  for (unsigned after = 1; after < 4 && harness.running(); ++after) {
    harness.withhold_read(kIdFetch, 2500, after);
    FetchRequest request = make_fetch(random, after & 1, kFetchBase);
    request.beats = 8;
    request.address &= ~0xfffull;
    harness.fetch(request);
    harness.wait([&] { return harness.withheld_timed_out(); }, 5000, "partial fetch time-out");
    harness.wait([&] { return harness.quiet(); }, 20, "partial fetch error beats");
    drain(harness, 20000);
    harness.wait([&] { return !harness.orphans_pending(); }, 5000, "late fetch beats");
  }

  // write data the slave will not take, then an engine reset
  unsigned before = harness.orphans_seen();
  harness.hold_wready = true;
  harness.store(shapes.transfer(store_base(), kStoreSpad, 0x40000, store_next));
  harness.wait([&] { return harness.orphans_seen() > before; }, 5000, "write time-out");
  harness.run(50);
  harness.abort = true;
  harness.wait([&] { return harness.idle(); }, 5000, "idle with write orphans");
  harness.engine_reset();
  harness.abort = false;
  // new stores and a record wait for the orphaned write data
  harness.store(shapes.transfer(store_base(), kStoreSpad, 0x40000, store_next));
  harness.record(make_record(random));
  harness.run(800);
  harness.hold_wready = false;
  drain(harness, 40000);
  harness.wait([&] { return !harness.orphans_pending(); }, 20000, "late write responses");

  // a record response that never comes in time
  harness.withhold_write(kIdRecord, 2000);
  harness.record(make_record(random));
  harness.wait([&] { return harness.withheld_timed_out(); }, 5000, "record time-out");
  harness.abort = true;
  harness.wait([&] { return harness.idle(); }, 5000, "idle with a record orphan");
  harness.engine_reset();
  harness.abort = false;
  harness.wait([&] { return !harness.orphans_pending(); }, 20000, "late record response");
  // the record port works again once its orphan is gone
  harness.record(make_record(random));
  drain(harness, 20000);
  harness.report().check(harness.orphans_seen() >= 4, "%u time-outs", harness.orphans_seen());
  const auto& ages = harness.timeout_ages_;
  if (!ages.empty())
    std::printf("time-out events %zu to %zu cycles after the address handshake, limit %u\n",
                size_t(*std::min_element(ages.begin(), ages.end())),
                size_t(*std::max_element(ages.begin(), ages.end())), harness.timeout);
  harness.finish_checks();
}

// A record whose write response never comes, then one whose data the slave
// never takes. Each completes with rec_err and rec_timeout in the cycle after
// its time-out, the unit goes idle with the orphan outstanding, and after an
// engine reset and the late response the next record is written normally.
void test_record_timeout(Harness& harness) {
  Random& random = harness.random();
  harness.timeout = 150 + random.below(251);
  harness.slave = SlaveConfig{20, 40, 10, 0, 0, 0};
  for (unsigned round = 0; round < 4 && harness.running(); ++round) {
    bool hold_data = round & 1;
    uint64_t done = harness.records_done();
    uint64_t timed_out = harness.records_timed_out();
    size_t events = harness.events().size();
    if (hold_data) {
      harness.hold_wready = true;
    } else {
      harness.withhold_write(kIdRecord, 5000);
    }
    RecordRequest request = make_record(random);
    harness.record(request);
    if (!harness.wait([&] { return harness.records_timed_out() == timed_out + 1; },
                      harness.timeout + 300,
                      hold_data ? "record with its data held: completion after the time-out"
                                : "record with no write response: completion after the time-out"))
      return;
    harness.report().check(harness.records_done() == done, "a timed-out record also completed");

    // the orphan does not keep the unit busy, so the engine reset can go ahead
    harness.wait([&] { return harness.idle(); }, 50, "idle with a record orphan");
    harness.report().check(harness.writes_out() == 1, "%u writes outstanding with a record orphan",
                           harness.writes_out());
    harness.run(random.below(200));
    harness.engine_reset();
    harness.hold_wready = false;
    harness.wait([&] { return harness.idle(); }, 50, "idle after the engine reset");
    unsigned timeouts = 0;
    for (size_t i = events; i < harness.events().size(); ++i)
      if (harness.events()[i].code == kEvTimeout) {
        ++timeouts;
        harness.report().check(harness.events()[i].address == request.address,
                               "time-out at 0x%010" PRIx64 ", record at 0x%010" PRIx64,
                               harness.events()[i].address, request.address);
      }
    harness.report().check(timeouts == 1, "%u time-out events for one record", timeouts);

    // the record identifier is free again once the late response is in
    harness.wait([&] { return !harness.orphans_pending(); }, 30000, "late record response");
    harness.record(make_record(random));
    drain(harness, 20000);
    harness.report().check(harness.records_done() == done + 1, "record after the orphan");
  }
  // orphaned in the cycle of the time-out, completed in the next
  for (uint64_t age : harness.record_timeout_ages_)
    harness.report().check(age == harness.timeout + 1,
                           "record completed %" PRIu64 " cycles after its address, time-out %u",
                           age, harness.timeout);
  harness.finish_checks();
}

// engine reset and power reset in mid-traffic, then a command in the first cycle
void test_reset(Harness& harness) {
  Random& random = harness.random();
  for (unsigned round = 0; round < 6 && harness.running(); ++round) {
    mixed_traffic(harness, 10, 8, 3, 8, 3, 0);
    harness.run(300 + random.below(2500));
    if (round % 2 == 0) {
      harness.engine_reset();
    } else {
      harness.power_reset();
      harness.clear_events();
    }
    // a command in the first cycle after the reset
    mixed_traffic(harness, 4, 3, 1, 4, 1, 0);
    drain(harness, 400000);
    harness.wait([&] { return !harness.orphans_pending(); }, 20000, "orphans after reset");
  }
  harness.report().check(harness.loads_done() > 0 && harness.stores_done() > 0, "no traffic");
  harness.finish_checks();
}


// transfers of whole 8-beat bursts, each in memory of its own
LoadCommand stream_command(Random& random, uint64_t mem, uint32_t spad) {
  LoadCommand command;
  command.row_bytes = 256 * (1 + random.below(8));
  command.rows = 1 + random.below(4);
  command.mem_stride = command.row_bytes + 256 * random.below(4);
  command.spad_stride = command.row_bytes;
  command.mem = mem;
  command.spad = spad;
  return command;
}

// the data channel's rate over the window, and as many transactions in flight
// at the first burst of each command as at any other burst
void check_stream(Harness& harness, const char* kind, const std::vector<Issue>& issues,
                  const std::vector<LoadCommand>& commands, uint64_t window_start,
                  uint64_t window_end, uint64_t beats, double want_rate, unsigned want_in_flight) {
  Report& report = harness.report();
  double cycles = double(window_end - window_start);
  double rate = cycles > 0 ? double(beats) / cycles : 0.0;
  std::set<uint64_t> firsts;
  for (auto& command : commands) firsts.insert(command.mem);
  unsigned boundaries = 0;
  unsigned fewest = kMaxOutstanding;
  unsigned fewest_inner = kMaxOutstanding;
  double total = 0;
  unsigned counted = 0;
  for (auto& issue : issues) {
    if (issue.cycle < window_start || issue.cycle > window_end) continue;
    total += issue.in_flight;
    ++counted;
    if (firsts.count(issue.address)) {
      ++boundaries;
      fewest = std::min(fewest, issue.in_flight);
    } else {
      fewest_inner = std::min(fewest_inner, issue.in_flight);
    }
  }
  std::printf("%s stream: %u command boundaries in %.0f cycles, %.3f beats per cycle, "
              "%.2f in flight on average, fewest %u at a command's first burst and %u at "
              "the others\n",
              kind, boundaries, cycles, rate, counted ? total / counted : 0.0, fewest,
              fewest_inner);
  report.check(boundaries >= 10, "%s stream: only %u command boundaries in the window", kind,
               boundaries);
  report.check(rate >= want_rate, "%s stream: %.3f beats per cycle across command boundaries",
               kind, rate);
  report.check(fewest + 1 >= fewest_inner && fewest >= want_in_flight,
               "%s stream: %u in flight at the first burst of a command, %u at the others", kind,
               fewest, fewest_inner);
}

// back-to-back loads at 200 cycles keep 32 reads in flight across command boundaries
void test_load_stream(Harness& harness) {
  Random& random = harness.random();
  harness.spad_ready = 100;
  harness.slave = SlaveConfig{200, 200, 0, 0, 0, 0};
  std::vector<LoadCommand> commands;
  uint64_t mem = kLoadBase;
  uint32_t spad_next = 0;
  for (unsigned i = 0; i < 40; ++i) {
    LoadCommand command = stream_command(random, mem, kLoadSpad + spad_next);
    mem += uint64_t(command.rows) * command.mem_stride + 4096;
    spad_next = (spad_next + command.rows * command.row_bytes) % 0x30000;
    commands.push_back(command);
  }
  harness.log_bus(true);
  for (auto& command : commands) harness.load(command);
  harness.wait([&] { return harness.ld_accepts().size() >= 4; }, 20, "four loads taken");
  const auto& accepts = harness.ld_accepts();
  if (accepts.size() >= 4)
    harness.report().check(accepts[3] - accepts[0] <= 4,
                           "the first four loads were taken over %" PRIu64 " cycles",
                           accepts[3] - accepts[0]);
  std::vector<uint64_t> beats_at;
  uint64_t start = harness.cycle();
  while (harness.running() && harness.loads_done() < commands.size() &&
         harness.cycle() < start + 100000) {
    beats_at.push_back(harness.r_beats());
    harness.step();
  }
  const auto& issues = harness.ar_log();
  if (harness.report().check(!issues.empty() && !accepts.empty(), "no read was issued")) {
    uint64_t window_start = accepts.front() + 300;
    uint64_t window_end = issues.back().cycle;
    if (harness.report().check(window_end > window_start + 1000 && window_end < start + beats_at.size(),
                               "load stream window %" PRIu64 " to %" PRIu64, window_start,
                               window_end))
      check_stream(harness, "load", issues, commands, window_start, window_end,
                   beats_at[window_end - start] - beats_at[window_start - start], 0.95,
                   kMaxOutstanding - 1);
  }
  drain(harness, 20000);
  harness.report().check(harness.loads_done() == commands.size(), "loads done %" PRIu64,
                         harness.loads_done());
  harness.finish_checks();
}

// back-to-back stores keep one beat per cycle at 200 cycles, which takes
// about 27 writes in flight, and keep 32 in flight at 300 cycles, both
// across command boundaries
void test_store_stream(Harness& harness) {
  Random& random = harness.random();
  harness.spad_ready = 100;
  const unsigned latencies[2] = {200, 300};
  unsigned total = 0;
  for (unsigned pass = 0; pass < 2 && harness.running(); ++pass) {
    harness.slave = SlaveConfig{latencies[pass], latencies[pass], 0, 0, 0, 0};
    std::vector<LoadCommand> commands;
    uint64_t mem = store_base();
    uint32_t spad_next = 0;
    for (unsigned i = 0; i < 40; ++i) {
      LoadCommand command = stream_command(random, mem, kStoreSpad + spad_next);
      mem += uint64_t(command.rows) * command.mem_stride + 4096;
      spad_next = (spad_next + command.rows * command.row_bytes) % 0x30000;
      commands.push_back(command);
    }
    total += commands.size();
    harness.log_bus(true);
    for (auto& command : commands) harness.store(command);
    harness.wait([&] { return harness.st_accepts().size() >= 4; }, 20, "four stores taken");
    const auto& accepts = harness.st_accepts();
    if (accepts.size() >= 4)
      harness.report().check(accepts[3] - accepts[0] <= 4,
                             "the first four stores were taken over %" PRIu64 " cycles",
                             accepts[3] - accepts[0]);
    std::vector<uint64_t> beats_at;
    uint64_t start = harness.cycle();
    while (harness.running() && harness.stores_done() < total && harness.cycle() < start + 100000) {
      beats_at.push_back(harness.w_beats());
      harness.step();
    }
    const auto& issues = harness.aw_log();
    if (harness.report().check(!issues.empty() && !accepts.empty(), "no write was issued")) {
      uint64_t window_start = accepts.front() + 300;
      uint64_t window_end = issues.back().cycle;
      std::printf("latency %u: ", latencies[pass]);
      if (harness.report().check(
              window_end > window_start + 1000 && window_end < start + beats_at.size(),
              "store stream window %" PRIu64 " to %" PRIu64, window_start, window_end))
        check_stream(harness, "store", issues, commands, window_start, window_end,
                     beats_at[window_end - start] - beats_at[window_start - start],
                     pass == 0 ? 0.95 : 0.0, pass == 0 ? 0 : kMaxOutstanding - 1);
    }
    drain(harness, 20000);
  }
  harness.report().check(harness.stores_done() == total, "stores done %" PRIu64,
                         harness.stores_done());
  harness.report().check(harness.store_reads_done() == total, "scratchpad releases %" PRIu64,
                         harness.store_reads_done());
  harness.finish_checks();
}

// a load that arrives while a long weight prefetch streams issues all its
// bursts before the prefetch issues another
void test_load_priority(Harness& harness) {
  Random& random = harness.random();
  harness.spad_ready = 100;
  for (unsigned round = 0; round < 3 && harness.running(); ++round) {
    harness.slave = SlaveConfig{200, 200, round == 2 ? 10u : 0u, 0, 0, 0};
    harness.log_bus(true);
    harness.weight(make_weights(harness, kWeightBase + 0x1000000ull * round, kWeightSpad, 12, 4096,
                                static_cast<uint16_t>(0x3c00 + round), 0));
    harness.run(500 + random.below(400));
    LoadCommand command{kLoadBase + 0x100000ull * round, kLoadSpad, 1024, 4 + random.below(4),
                        2048, 1024};
    harness.load(command);
    uint64_t loads = harness.loads_done();
    harness.wait([&] { return harness.loads_done() > loads; }, 20000, "priority load done");
    drain(harness, 40000);

    const auto& issues = harness.ar_log();
    const auto& accepts = harness.ld_accepts();
    if (!harness.report().check(accepts.size() == 1, "%zu loads taken", accepts.size())) continue;
    uint64_t taken = accepts.front();
    std::vector<uint64_t> load_issues;
    for (auto& issue : issues)
      if (issue.id == kIdLoad) load_issues.push_back(issue.cycle);
    unsigned bursts = command.rows * (command.row_bytes / 256);
    if (!harness.report().check(load_issues.size() == bursts, "%zu load bursts, expected %u",
                                load_issues.size(), bursts))
      continue;
    unsigned weights_before = 0;
    unsigned weights_between = 0;
    unsigned weights_after = 0;
    for (auto& issue : issues) {
      if (issue.id != kIdWeight) continue;
      if (issue.cycle < taken) ++weights_before;
      else if (issue.cycle > load_issues.front() && issue.cycle < load_issues.back()) ++weights_between;
      else if (issue.cycle > load_issues.back()) ++weights_after;
    }
    std::printf("round %u: load taken at %" PRIu64 ", its %u bursts issued from %" PRIu64
                " to %" PRIu64 ", weight bursts %u before, %u between, %u after\n",
                round, taken, bursts, load_issues.front(), load_issues.back(), weights_before,
                weights_between, weights_after);
    harness.report().check(weights_before >= kMaxOutstanding,
                           "only %u weight bursts before the load", weights_before);
    harness.report().check(weights_after > 0, "the weight prefetch ended before the load");
    harness.report().check(load_issues.front() <= taken + 40,
                           "first load burst %" PRIu64 " cycles after the load was taken",
                           load_issues.front() - taken);
    harness.report().check(weights_between == 0, "%u weight bursts among the load's bursts",
                           weights_between);
  }
  harness.finish_checks();
}

// st_read_done comes once per store in order, after its last scratchpad beat
// and before st_done, and the scratchpad range is free from then on
void test_store_release(Harness& harness) {
  Random& random = harness.random();
  harness.scramble_released = true;
  const unsigned count = 40;
  uint32_t spad_next = 0;
  for (unsigned i = 0; i < count; ++i) {
    LoadCommand command;
    command.row_bytes = 32 * (1 + random.below(24));
    command.rows = 1 + random.below(4);
    command.spad_stride = command.row_bytes + 32 * random.below(3);
    command.mem_stride = command.row_bytes + 32 * random.below(200);
    command.spad = kStoreSpad + spad_next;
    spad_next += command.rows * command.spad_stride;
    uint64_t offset = align(random.next() % 0x400000);
    if (random.chance(40)) offset = (offset | 0xfff) - 32 * random.below(4) - 31;
    command.mem = store_base() + align(offset);
    harness.store(command);
  }
  harness.report().check(spad_next <= 0x40000, "store ranges overlap");
  drain(harness, 400000);
  harness.report().check(harness.stores_done() == count, "stores done %" PRIu64,
                         harness.stores_done());
  harness.report().check(harness.store_reads_done() == count, "scratchpad releases %" PRIu64,
                         harness.store_reads_done());
  harness.finish_checks();
}

// events that meet are each reported once while ev_ready is held low for
// random stretches, and a held event keeps the unit from idle
void test_events(Harness& harness) {
  harness.ev_hold_chance = 4;
  harness.ev_hold_max = 80;
  harness.slave.read_error = 6;
  harness.slave.write_error = 25;
  harness.slave.pair_errors = true;
  harness.check_data_ = false;
  mixed_traffic(harness, 30, 40, 12, 20, 6, 30);
  drain(harness, 400000);
  harness.finish_checks();

  // runs of events taken in consecutive cycles
  const auto& log = harness.event_log();
  size_t longest = 0;
  for (size_t i = 0; i < log.size();) {
    size_t j = i + 1;
    while (j < log.size() && log[j].first == log[j - 1].first + 1) ++j;
    longest = std::max(longest, j - i);
    i = j;
  }
  std::printf("%zu events, %" PRIu64 " held before they were taken, %" PRIu64
              " cycles with error responses on both channels, longest run %zu\n",
              log.size(), harness.events_held(), harness.error_pairs(), longest);
  harness.report().check(harness.error_pairs() > 0, "no cycle with two error responses");
  harness.report().check(harness.events_held() > 10, "only %" PRIu64 " events were held",
                         harness.events_held());

  // crc mismatches and write error responses held together with a load behind
  // them, while ev_ready stays low
  harness.slave = SlaveConfig{50, 100, 0, 0, 100, 0};
  harness.ev_hold_chance = 0;
  harness.ev_block = true;
  uint64_t loads = harness.loads_done();
  size_t logged = harness.event_log().size();
  harness.weight(make_weights(harness, kWeightBase + 0x4000000, kWeightSpad, 3, 512, 0x7e57, 100, 1));
  uint32_t store_next = 0;
  Shapes shapes(harness.random());
  for (unsigned i = 0; i < 2; ++i)
    harness.store(shapes.transfer(store_base(), kStoreSpad, 0x40000, store_next));
  harness.wait([&] { return harness.event_shown(); }, 2000, "first held event");
  harness.load(LoadCommand{kLoadBase + 0x800000, kLoadSpad, 256, 1, 256, 256});
  unsigned busy = 0;
  unsigned shown = 0;
  for (unsigned i = 0; i < 3000 && harness.running(); ++i) {
    busy += !harness.idle();
    shown += harness.event_shown();
    harness.step();
  }
  harness.report().check(shown == 3000, "event shown in %u of 3000 cycles with ev_ready low",
                         shown);
  harness.report().check(busy == 3000, "idle in %u of 3000 cycles with an event held",
                         3000 - busy);
  harness.report().check(harness.loads_done() == loads, "ld_done passed a held event");
  harness.report().check(harness.event_log().size() == logged, "an event was taken with ev_ready low");
  harness.ev_block = false;
  drain(harness, 20000);
  harness.report().check(harness.loads_done() == loads + 1, "ld_done after the events");

  // the held events leave in one run, crc and response events among them
  const auto& held = harness.event_log();
  bool crc = false;
  bool response = false;
  size_t run = 0;
  for (size_t k = logged; k < held.size(); ++k) {
    if (k > logged && held[k].first != held[k - 1].first + 1) break;
    ++run;
    crc |= held[k].second.code == kEvCrc;
    response |= held[k].second.code == kEvWrSlverr || held[k].second.code == kEvWrDecerr;
  }
  std::printf("%zu events after the release, the first %zu in consecutive cycles\n",
              held.size() - logged, run);
  harness.report().check(crc && response && run >= 4,
                         "held events left in a run of %zu, crc %d, write response %d", run, crc,
                         response);
  harness.finish_checks();
}

// acknowledgements of scratchpad writes come late, in order, behind weight
// writes too, and a load is done only after that of its last write
void test_load_wack(Harness& harness) {
  harness.wack_delay_min = 6;
  harness.wack_delay_max = 120;
  mixed_traffic(harness, 60, 0, 10, 20, 0, 0);
  drain(harness, 400000);
  harness.report().check(harness.loads_done() == 60, "loads done %" PRIu64, harness.loads_done());
  std::printf("%" PRIu64 " scratchpad writes, %" PRIu64 " loads done more than 8 cycles after their last write\n",
              harness.writes_made(), harness.loads_late_ack());
  harness.report().check(harness.loads_late_ack() >= 30, "only %" PRIu64 " loads met a late acknowledgement",
                         harness.loads_late_ack());

  // one beat whose acknowledgement comes 300 cycles after its write: the done
  // follows the acknowledgement within two cycles
  for (uint32_t spad : {kLoadSpad, kParamBit | 0x200u}) {
    harness.wack_delay_min = 300;
    harness.wack_delay_max = 300;
    uint64_t loads = harness.loads_done();
    uint64_t writes = harness.writes_made();
    bool param = spad & kParamBit;
    harness.load(LoadCommand{(param ? kParamSource : kLoadBase) + 0x900000, spad, 32, 1, 32, 32});
    harness.wait([&] { return harness.writes_made() == writes + (param ? 4 : 1); }, 2000,
                 "scratchpad write of the held load");
    uint64_t written = harness.cycle();
    harness.wait([&] { return harness.loads_done() == loads + 1; }, 2000, "held load done");
    uint64_t waited = harness.cycle() - written;
    std::printf("%s load done %" PRIu64 " cycles after its last write\n", param ? "parameter" : "activation",
                waited);
    harness.report().check(waited >= 300 && waited <= 303,
                           "load done %" PRIu64 " cycles after its last write, acknowledged after 300",
                           waited);
  }
  harness.wack_delay_min = 6;
  harness.wack_delay_max = 6;
  drain(harness, 20000);
  harness.finish_checks();
}

// a response on the bus exactly at the time-out is taken, one cycle later it is
// an orphan's, for reads and writes
void test_timeout_edge(Harness& harness) {
  Random& random = harness.random();
  harness.timeout = 300;
  harness.slave = SlaveConfig{20, 40, 0, 0, 0, 0};
  harness.spad_ready = 100;
  for (unsigned round = 0; round < 4 && harness.running(); ++round) {
    bool write = round & 1;
    bool late = round & 2;
    uint64_t delay = harness.timeout + (late ? 1 : 0);
    unsigned orphans = harness.orphans_seen();
    harness.respond_at(write ? kIdStore : kIdLoad, write, delay, late);
    LoadCommand command{(write ? store_base() : kLoadBase + 0x10000ull * round) + 32 * random.below(64),
                        write ? kStoreSpad : kLoadSpad, 32, 1, 32, 32};
    if (write) {
      harness.store(command);
    } else {
      harness.load(command);
    }
    harness.run(delay + 200);
    harness.report().check(harness.orphans_seen() == orphans + (late ? 1 : 0),
                           "%s response %" PRIu64 " cycles after its address: %u time-outs",
                           write ? "write" : "read", delay, harness.orphans_seen() - orphans);
    if (late) {
      harness.abort = true;
      harness.gate_open = false;
      harness.wait([&] { return harness.idle(); }, 5000, "idle after the time-out");
      harness.engine_reset();
      harness.abort = false;
      harness.gate_open = true;
      harness.wait([&] { return !harness.orphans_pending(); }, 5000, "late response");
    } else {
      drain(harness, 5000);
    }
    harness.respond_normally();
  }
  harness.report().check(harness.loads_done() == 1 && harness.stores_done() == 1,
                         "%" PRIu64 " loads and %" PRIu64 " stores done in time",
                         harness.loads_done(), harness.stores_done());
  harness.finish_checks();
}

// the scratchpad of the port contract: ready drawn in every cycle whatever
// the request, read data in order after random extra delays, and late
// acknowledgements of its writes
void contract_spad(Harness& harness) {
  harness.spad_ready = 60;
  harness.spad_extra_chance = 40;
  harness.spad_extra_min = 1;
  harness.spad_extra_max = 30;
  harness.wack_delay_min = 6;
  harness.wack_delay_max = 80;
}

// every transfer against that scratchpad, then stores cut by short aborts
// whose reads return after the abort has ended, then the rate with three
// cycles more than the pipeline's latency
void test_spad_contract(Harness& harness) {
  Random& random = harness.random();
  contract_spad(harness);
  mixed_traffic(harness, 30, 30, 10, 20, 10, 25);
  drain(harness, 400000);
  harness.finish_checks();

  Shapes shapes(random);
  uint32_t store_next = 0;
  for (unsigned round = 0; round < 6 && harness.running(); ++round) {
    for (unsigned i = 0; i < 6; ++i)
      harness.store(shapes.transfer(store_base(), kStoreSpad, 0x40000, store_next));
    harness.run(100 + random.below(600));
    // the reads accepted up to the abort return long after it
    harness.spad_extra_chance = 100;
    harness.spad_extra_min = 40;
    harness.spad_extra_max = 120;
    harness.run(4);
    harness.spad_extra_chance = 40;
    harness.spad_extra_min = 1;
    harness.spad_extra_max = 30;
    uint64_t stores = harness.stores_done();
    harness.abort_pulse(1 + random.below(3));
    // new stores from the first cycle after the abort, exact despite the late reads
    for (unsigned i = 0; i < 4; ++i)
      harness.store(shapes.transfer(store_base(), kStoreSpad, 0x40000, store_next));
    drain(harness, 100000);
    harness.report().check(harness.stores_done() == stores + 4,
                           "%" PRIu64 " stores done after the abort, expected 4",
                           harness.stores_done() - stores);
  }
  std::printf("%" PRIu64 " scratchpad reads returned after their abort had ended\n",
              harness.late_drops());
  harness.report().check(harness.late_drops() >= 20, "only %" PRIu64 " reads returned after their abort",
                         harness.late_drops());
  harness.finish_checks();

  harness.spad_ready = 100;
  harness.spad_extra_chance = 100;
  harness.spad_extra_min = 3;
  harness.spad_extra_max = 3;
  harness.slave = SlaveConfig{200, 200, 0, 0, 0, 0};
  harness.store(LoadCommand{store_base(), kStoreSpad, 4096, 48, 4096, 4096});
  harness.run(400);
  uint64_t start = harness.cycle();
  uint64_t w_start = harness.w_beats();
  harness.run(4000);
  double w_rate = double(harness.w_beats() - w_start) / double(harness.cycle() - start);
  std::printf("scratchpad latency %u: write beats per cycle %.3f\n", kSpadLatency + 3, w_rate);
  harness.report().check(w_rate >= 0.97, "write rate %.3f beats per cycle", w_rate);
  drain(harness, 100000);
  harness.finish_checks();
}

// a weight block is ok only after the acknowledgement of its last write
void test_weight_wack(Harness& harness) {
  contract_spad(harness);
  harness.wack_delay_max = 120;
  mixed_traffic(harness, 10, 0, 20, 0, 0, 20);
  drain(harness, 400000);
  std::printf("%" PRIu64 " blocks ok, %" PRIu64 " more than 8 cycles after their last write\n",
              harness.blocks_ok(), harness.blocks_late_ack());
  harness.report().check(harness.blocks_late_ack() >= 20,
                         "only %" PRIu64 " blocks met a late acknowledgement",
                         harness.blocks_late_ack());

  // a block whose writes are acknowledged 300 cycles late: its pulse follows
  // the acknowledgement of the last one within two cycles
  harness.spad_ready = 100;
  harness.wack_delay_min = 300;
  harness.wack_delay_max = 300;
  uint64_t blocks = harness.blocks_ok();
  uint64_t writes = harness.writes_made();
  harness.weight(make_weights(harness, kWeightBase + 0x2000000, kWeightSpad, 1, 64, 0x0bad, 0));
  harness.wait([&] { return harness.writes_made() == writes + 2; }, 2000,
               "scratchpad writes of the held block");
  uint64_t written = harness.cycle();
  harness.wait([&] { return harness.blocks_ok() == blocks + 1; }, 2000, "held block ok");
  uint64_t waited = harness.cycle() - written;
  std::printf("block ok %" PRIu64 " cycles after its last write\n", waited);
  harness.report().check(waited >= 300 && waited <= 303,
                         "block ok %" PRIu64 " cycles after its last write, acknowledged after 300",
                         waited);
  harness.wack_delay_min = 6;
  harness.wack_delay_max = 6;
  drain(harness, 20000);
  harness.finish_checks();
}

// corrupts one block of a weight load in memory and expects its event
void fail_block(Harness& harness, WeightCommand& command, unsigned block, int fault) {
  uint64_t header = command.mem + uint64_t(block) * (command.payload + 32);
  uint64_t byte = fault == 1 ? header + 32 + harness.random().below(command.payload)
                             : header + 4 + harness.random().below(4);
  harness.memory().set(byte, harness.memory().get(byte) ^ (1u << harness.random().below(8)));
  command.fault[block] = fault;
  harness.expected_events().insert({fault == 1 ? kEvCrc : kEvTag, header});
}

// The last block of a load fails its crc or tag check while the scratchpad
// holds back every acknowledgement for 300 cycles. Its event follows its last
// write within four cycles, also behind passing blocks that still wait for
// their acknowledgements, it gets no pulse, and the done comes two cycles
// after the acknowledgement of the load's last write. A clean load queued
// behind keeps its order.
void test_weight_last(Harness& harness) {
  constexpr uint32_t kPayload = 64;
  constexpr uint64_t kAckDelay = 300;
  struct Case {
    int fault;
    unsigned blocks;
    int earlier_fault;
  };
  const Case cases[] = {{1, 1, 0}, {1, 3, 0}, {2, 1, 0}, {2, 3, 0}, {1, 4, 2}, {2, 4, 1}};
  harness.spad_ready = 100;
  uint64_t mem = kWeightBase + 0x3000000;
  for (const Case& test : cases) {
    if (!harness.running()) break;
    harness.wack_delay_min = kAckDelay;
    harness.wack_delay_max = kAckDelay;
    uint16_t tag = static_cast<uint16_t>(harness.random().next());
    WeightCommand command = make_weights(harness, mem, kWeightSpad, test.blocks, kPayload, tag, 0);
    unsigned last = test.blocks - 1;
    fail_block(harness, command, last, test.fault);
    if (test.earlier_fault) fail_block(harness, command, 1, test.earlier_fault);
    unsigned passing = last - (test.earlier_fault ? 1 : 0);
    uint64_t header = mem + uint64_t(last) * (kPayload + 32);
    unsigned code = test.fault == 1 ? kEvCrc : kEvTag;
    mem += uint64_t(test.blocks) * (kPayload + 32);
    WeightCommand behind =
        make_weights(harness, mem, kWeightSpad + 0x1000, 2, kPayload, tag ^ 0x5555, 0);
    mem += 2 * (kPayload + 32) + 0x1000;

    uint64_t blocks_before = harness.blocks_ok();
    uint64_t done_before = harness.weights_done();
    uint64_t writes = harness.writes_made() + test.blocks * (kPayload / kBeat);
    size_t logged = harness.event_log().size();
    harness.weight(command);
    harness.weight(behind);

    // first cycle after each of the four steps, whatever their order
    uint64_t written = 0;
    uint64_t raised = 0;
    uint64_t acked = 0;
    uint64_t finished = 0;
    auto last_event = [&] {
      const auto& log = harness.event_log();
      for (size_t i = logged; i < log.size(); ++i)
        if (log[i].second.address == header) return true;
      return false;
    };
    harness.wait(
        [&] {
          uint64_t now = harness.cycle();
          if (!written && harness.writes_made() >= writes) written = now;
          if (!raised && last_event()) raised = now;
          if (!acked && harness.writes_acked() >= writes) acked = now;
          if (!finished && harness.weights_done() > done_before) finished = now;
          return written && raised && acked && finished;
        },
        3000, "write, event, acknowledgement and done of the failing load");
    if (!harness.running()) break;

    std::printf("%s mismatch in block %u of %u: event %" PRIu64 ", acknowledgement %" PRIu64
                ", done %" PRIu64 " cycles after the last write\n",
                test.fault == 1 ? "crc" : "tag", last, test.blocks, raised - written,
                acked - written, finished - written);
    unsigned codes = 0;
    for (size_t i = logged; i < harness.event_log().size(); ++i) {
      const Event& event = harness.event_log()[i].second;
      if (event.address == header) {
        ++codes;
        harness.report().check(event.code == code, "event 0x%02x for block %u, expected 0x%02x",
                               event.code, last, code);
      }
    }
    harness.report().check(codes == 1, "%u events for block %u", codes, last);
    harness.report().check(raised - written <= 4,
                           "event %" PRIu64 " cycles after the block's last write",
                           raised - written);
    harness.report().check(acked - written >= kAckDelay,
                           "last write acknowledged after %" PRIu64 " cycles", acked - written);
    harness.report().check(finished == acked + 2,
                           "done %" PRIu64 " cycles after the last write, acknowledged after %" PRIu64,
                           finished - written, acked - written);
    harness.report().check(harness.blocks_ok() == blocks_before + passing,
                           "%" PRIu64 " blocks ok at the done, expected %u",
                           harness.blocks_ok() - blocks_before, passing);

    harness.wack_delay_min = 6;
    harness.wack_delay_max = 6;
    drain(harness, 20000);
    harness.report().check(harness.blocks_ok() == blocks_before + passing + 2 &&
                               harness.weights_done() == done_before + 2,
                           "%" PRIu64 " blocks ok and %" PRIu64 " loads done, expected %u and 2",
                           harness.blocks_ok() - blocks_before,
                           harness.weights_done() - done_before, passing + 2);
  }
  harness.finish_checks();
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vsmn_dma>(context.get());
  Report report(context.get(), "dma");
  Harness harness(context.get(), dut.get(), &report);

  std::string test = plusarg_str(context.get(), "scenario", report.name().c_str());
  const std::map<std::string, void (*)(Harness&)> scenarios = {
      {"load", test_load},
      {"store", test_store},
      {"weight", test_weight},
      {"outstanding", test_outstanding},
      {"errors", test_errors},
      {"timeout", test_timeout},
      {"poison", test_poison},
      {"reset", test_reset},
      {"load_stream", test_load_stream},
      {"store_stream", test_store_stream},
      {"load_priority", test_load_priority},
      {"store_release", test_store_release},
      {"events", test_events},
      {"timeout_edge", test_timeout_edge},
      {"record_timeout", test_record_timeout},
      {"load_wack", test_load_wack},
      {"spad_contract", test_spad_contract},
      {"weight_wack", test_weight_wack},
      {"weight_last", test_weight_last},
  };
  harness.power_on();
  auto scenario = scenarios.find(test);
  if (scenario == scenarios.end()) {
    report.fail("unknown scenario %s", test.c_str());
  } else {
    scenario->second(harness);
  }
  dut->final();
  return report.finish();
}
