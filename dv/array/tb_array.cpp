#include <algorithm>
#include <cstring>
#include <deque>
#include <memory>
#include <vector>

#include "Vsmn_array.h"
#include "smn_tb.h"

#ifndef ARRAY_NUM_PE
#define ARRAY_NUM_PE 32
#endif
#ifndef ARRAY_PE_MULTS
#define ARRAY_PE_MULTS 32
#endif

namespace {

constexpr int NUM_PE = ARRAY_NUM_PE;
constexpr int PE_MULTS = ARRAY_PE_MULTS;

// the simulator renames the port abort, which is also a C library function
#define abort_port __SYM__abort

constexpr int kHalf = PE_MULTS / 2;
constexpr int kTileBytes = NUM_PE * PE_MULTS / 2;
constexpr int kRows = 64;
constexpr int kLatency = 5;
constexpr uint32_t kSpadBytes = 1u << 21;
constexpr int kMode8x4 = 0;
constexpr int kModeQk = 1;
constexpr int kModeAv = 2;

enum Pattern { kRandom, kMax, kMin, kMixed, kCorners, kPatterns };

struct Command {
  int mode = 0;
  int bank = 0;
  bool first = false;
  bool last = false;
  uint32_t w_addr = 0;
  uint32_t w_pitch = 0;
  bool bias_en = false;
  uint32_t bias_addr = 0;
  uint32_t x_addr = 0;
  uint32_t x_pitch = 0;
  int rows = 0;
  int rows_valid = 0;
  int k_valid = 0;
  int n_valid = 0;
};

struct Pass {
  int id = 0;
  int mode = 0;
  int bank = 0;
  int rows = 0;
  int rows_valid = 0;
  std::vector<Command> commands;
  std::vector<int64_t> expect;  // rows x NUM_PE
  std::vector<uint32_t> bias;   // NUM_PE
  int rows_seen = 0;
};

struct Read {
  uint64_t due;
  uint32_t addr;
  int bytes;
  unsigned lanes;
};

// a read the array must issue, with the lanes that hold bytes of its step
struct ExpectedRead {
  uint32_t addr;
  bool wide;
  unsigned lanes;
};

// a QK or AV pass placed by hand: head size, head offsets, and the address
// that the last row of the streamed or loaded operand ends at (0 to allocate)
struct HeadShape {
  int dims = 0;
  int keys = 0;
  uint32_t offset = 0;
  uint32_t stream_end = 0;
  uint32_t loader_end = 0;
};

struct Options {
  unsigned str_ready = 100;
  unsigned tld_ready = 100;
  unsigned tc_gap = 0;
  unsigned release_max = 0;
  unsigned release_min = 0;
  int mode_mask = 7;
  bool fixed_rows = false;
  int fixed_chunks = 0;
  bool alternate_banks = true;
  // scratchpad of request buffers: stalls of up to stall_run cycles, and
  // responses rsp_extra to rsp_extra + rsp_spread cycles late, in order
  unsigned stall_run = 0;
  unsigned rsp_extra = 0;
  unsigned rsp_spread = 0;
};

// ready of a port as a register of the scratchpad, never looking at valid
class PortReady {
 public:
  bool next(smn::Random& random, unsigned percent, unsigned stall_run) {
    if (stall_run == 0) return random.chance(percent);
    if (stall_left_ > 0) {
      --stall_left_;
      return false;
    }
    if (random.chance(percent)) return true;
    stall_left_ = random.below(stall_run);
    return false;
  }
  void clear() { stall_left_ = 0; }

 private:
  unsigned stall_left_ = 0;
};

class ArrayBench {
 public:
  ArrayBench(VerilatedContext* context, Vsmn_array* dut, smn::Report* report)
      : dut_(dut),
        report_(report),
        bench_(context, dut, report, 2000000),
        random_(report->seed()),
        mem_(kSpadBytes) {
    for (auto& byte : mem_) byte = static_cast<uint8_t>(random_.next());
    idle_inputs();
  }

  smn::Random& random() { return random_; }
  Options& options() { return options_; }
  uint64_t cycle() const { return bench_.cycle(); }
  bool running() const { return bench_.running(); }

  void reset() {
    dut_->rst_n = 0;
    idle_inputs();
    for (int i = 0; i < 4; ++i) bench_.tick();
    dut_->rst_n = 1;
    str_ready_.clear();
    tld_ready_.clear();
    drop_traffic();
  }

  // pass construction
  Pass& add_pass(int mode, Pattern pattern, const HeadShape* shape = nullptr) {
    Pass pass;
    pass.id = next_pass_id_++;
    pass.mode = mode;
    if (options_.alternate_banks) {
      pass.bank = next_bank_;
      next_bank_ ^= 1;
    } else {
      pass.bank = random_.below(2);
    }
    pass.rows = options_.fixed_rows ? kRows : 8 + random_.below(kRows - 7);
    pass.rows_valid = options_.fixed_rows ? kRows
                      : random_.chance(60)  ? pass.rows
                                            : 1 + random_.below(pass.rows);
    pass.expect.assign(static_cast<size_t>(pass.rows) * NUM_PE, 0);
    pass.bias.assign(NUM_PE, 0);
    if (mode == kMode8x4) build_8x4(pass, pattern);
    if (mode == kModeQk) build_qk(pass, pattern, shape);
    if (mode == kModeAv) build_av(pass, pattern, shape);
    for (auto& command : pass.commands) pending_commands_.push_back(command);
    queued_passes_.push_back(pass);
    return queued_passes_.back();
  }

  int random_mode() {
    for (;;) {
      int mode = random_.below(3);
      if (options_.mode_mask & (1 << mode)) return mode;
    }
  }

  size_t passes_in_flight() const { return queued_passes_.size() + active_passes_.size(); }
  size_t commands_waiting() const { return pending_commands_.size(); }
  size_t reads_in_flight() const { return str_reads_.size() + tld_reads_.size(); }
  uint64_t passes_checked() const { return passes_checked_; }

  // one clock cycle of every model
  void step() {
    drive_inputs();
    dut_->eval();
    sample();
    bench_.tick();
  }

  bool run_until_drained(uint64_t limit) {
    for (uint64_t i = 0; i < limit && running(); ++i) {
      if (pending_commands_.empty() && passes_in_flight() == 0 && dut_->idle) return true;
      step();
    }
    if (running()) report_->fail("array did not drain within %" PRIu64 " cycles", limit);
    return false;
  }

  void set_abort(bool value) { abort_ = value; }

  // after an abort the accumulator drops its banks and the producer its
  // commands, while reads already granted still return
  void drop_traffic(bool keep_reads = false) {
    pending_commands_.clear();
    queued_passes_.clear();
    active_passes_.clear();
    bank_state_[0] = bank_state_[1] = kFree;
    release_at_[0] = release_at_[1] = 0;
    if (!keep_reads) {
      str_reads_.clear();
      tld_reads_.clear();
    }
    tc_hold_ = false;
    gap_left_ = 0;
    str_expect_.clear();
    tld_expect_.clear();
  }

  void reset_alloc() { alloc_next_ = 0; }
  void add_fence(uint32_t addr) { fences_.push_back(addr); }
  uint64_t reads_checked() const { return reads_checked_; }
  uint64_t partial_reads() const { return partial_reads_; }

  // measurements
  uint64_t rows_out() const { return rows_out_; }
  uint64_t first_row_cycle() const { return first_row_cycle_; }
  uint64_t last_row_cycle() const { return last_row_cycle_; }
  uint64_t busy_cycles() const { return busy_cycles_; }
  uint64_t real_rows() const { return real_rows_; }
  uint64_t accepted() const { return accepted_; }
  uint64_t loaded() const { return loaded_; }
  uint64_t loaded_cycle(size_t index) const { return index < loaded_log_.size() ? loaded_log_[index] : 0; }
  uint64_t bias_cycle(int pass_id) const {
    for (auto& entry : bias_log_)
      if (entry.first == pass_id) return entry.second;
    return 0;
  }
  uint64_t release_cycle(int bank, size_t index) const {
    size_t seen = 0;
    for (auto& entry : release_log_)
      if (entry.first == bank && seen++ == index) return entry.second;
    return 0;
  }
  // commands of aborted passes are accepted but never loaded
  void reset_command_counts() { accepted_ = loaded_ = 0; }

  void reset_measurements() {
    rows_out_ = busy_cycles_ = real_rows_ = 0;
    first_row_cycle_ = last_row_cycle_ = 0;
  }

 private:
  enum BankState { kFree, kFilling, kFull };

  // operands
  int8_t value_s8(Pattern pattern, bool stream) {
    switch (pattern) {
      case kMax: return 127;
      case kMin: return -128;
      case kMixed: return stream ? 127 : -128;
      case kCorners: {
        static const int8_t corners[] = {127, -128, 0, -1, 1};
        return corners[random_.below(5)];
      }
      default: return static_cast<int8_t>(random_.next());
    }
  }
  int8_t value_s4(Pattern pattern) {
    switch (pattern) {
      case kMax: return 7;
      case kMin:
      case kMixed: return -8;
      case kCorners: {
        static const int8_t corners[] = {7, -8, 0, -1};
        return corners[random_.below(4)];
      }
      default: return static_cast<int8_t>(static_cast<int>(random_.below(16)) - 8);
    }
  }
  uint8_t value_u8(Pattern pattern) {
    switch (pattern) {
      case kMax:
      case kMin:
      case kMixed: return 255;
      case kCorners: {
        static const uint8_t corners[] = {255, 0, 1, 128, 127};
        return corners[random_.below(5)];
      }
      default: return static_cast<uint8_t>(random_.next());
    }
  }

  uint32_t allocate(uint32_t bytes, uint32_t align) {
    uint32_t base = (alloc_next_ + align - 1) / align * align;
    if (base + bytes > kAllocEnd) base = 0;
    alloc_next_ = base + bytes + 8 * random_.below(8);
    return base;
  }

  void store32(uint32_t addr, uint32_t value) {
    for (int i = 0; i < 4; ++i) mem_[(addr + i) % kSpadBytes] = static_cast<uint8_t>(value >> (8 * i));
  }

  void fill_bias(Pass& pass, Command& head, bool enable, uint32_t addr) {
    head.bias_en = enable;
    head.bias_addr = addr;
    for (int p = 0; p < NUM_PE; ++p) {
      uint32_t value = static_cast<uint32_t>(random_.next());
      if (random_.chance(10)) value = random_.chance(50) ? 0x7fffffffu : 0x80000000u;
      if (enable) {
        store32(addr + 4 * p, value);
        pass.bias[p] = value;
      }
    }
  }

  int chunks(int limit) {
    return options_.fixed_chunks ? options_.fixed_chunks : 1 + random_.below(limit);
  }

  // tiles packed two nibbles a byte, element-major, low nibble first
  void build_8x4(Pass& pass, Pattern pattern) {
    int count = chunks(4);
    int depth = count * PE_MULTS;
    std::vector<int8_t> weight(static_cast<size_t>(depth) * NUM_PE);
    for (auto& w : weight) w = value_s4(pattern);
    uint32_t w_base = allocate(count * kTileBytes + NUM_PE * 4, 32);
    for (int c = 0; c < count; ++c) {
      for (int i = 0; i < NUM_PE * PE_MULTS; ++i) {
        int p = i / PE_MULTS;
        int m = i % PE_MULTS;
        uint8_t nibble = weight[static_cast<size_t>(c * PE_MULTS + m) * NUM_PE + p] & 0xf;
        uint8_t& byte = mem_[w_base + c * kTileBytes + i / 2];
        byte = (i % 2 == 0) ? static_cast<uint8_t>((byte & 0xf0) | nibble)
                            : static_cast<uint8_t>((byte & 0x0f) | (nibble << 4));
      }
    }
    uint32_t pitch = (depth + 7) / 8 * 8 + 8 * random_.below(4);
    uint32_t x_base = allocate(pass.rows * pitch, 8);
    std::vector<int8_t> x(static_cast<size_t>(pass.rows) * depth);
    for (int r = 0; r < pass.rows; ++r) {
      for (int k = 0; k < depth; ++k) {
        int8_t value = value_s8(pattern, true);
        x[static_cast<size_t>(r) * depth + k] = value;
        mem_[x_base + r * pitch + k] = static_cast<uint8_t>(value);
      }
    }
    for (int c = 0; c < count; ++c) {
      Command command;
      command.mode = kMode8x4;
      command.bank = pass.bank;
      command.first = c == 0;
      command.last = c == count - 1;
      command.w_addr = w_base + c * kTileBytes;
      command.w_pitch = 4 * random_.below(64);
      command.x_addr = x_base + c * PE_MULTS;
      command.x_pitch = pitch;
      command.rows = pass.rows;
      command.rows_valid = pass.rows_valid;
      command.k_valid = PE_MULTS;
      command.n_valid = NUM_PE;
      pass.commands.push_back(command);
    }
    fill_bias(pass, pass.commands[0], random_.chance(80), w_base + count * kTileBytes);
    for (int r = 0; r < pass.rows_valid; ++r)
      for (int p = 0; p < NUM_PE; ++p) {
        int64_t sum = 0;
        for (int k = 0; k < depth; ++k)
          sum += int64_t(x[static_cast<size_t>(r) * depth + k]) * weight[static_cast<size_t>(k) * NUM_PE + p];
        pass.expect[static_cast<size_t>(r) * NUM_PE + p] = sum;
      }
  }

  uint32_t pitch4(uint32_t minimum) { return (minimum + 3) / 4 * 4 + 4 * random_.below(6); }

  // base of a tensor whose last row's bytes end just below end, within the
  // word alignment of its offset
  uint32_t place(uint32_t end, int rows, uint32_t pitch, uint32_t row_bytes) {
    uint32_t base = end - row_bytes - static_cast<uint32_t>(rows - 1) * pitch;
    return base & ~3u;
  }

  // keys are the elements, head dimensions the lanes
  void build_qk(Pass& pass, Pattern pattern, const HeadShape* shape) {
    int dims = options_.fixed_chunks || random_.chance(30) ? kHalf * chunks(3) : 1 + random_.below(3 * kHalf);
    if (shape) dims = shape->dims;
    int count = (dims + kHalf - 1) / kHalf;
    int keys = random_.chance(50) ? NUM_PE : 1 + random_.below(NUM_PE);
    uint32_t offset = shape ? shape->offset : 4 * random_.below(9);
    uint32_t q_pitch = pitch4(offset + count * kHalf);
    uint32_t k_pitch = pitch4(offset + count * kHalf);
    uint32_t q_base = shape && shape->stream_end ? place(shape->stream_end, pass.rows, q_pitch, offset + dims)
                                                 : allocate(pass.rows * q_pitch + 64, 64);
    uint32_t k_base = shape && shape->loader_end ? place(shape->loader_end, keys, k_pitch, offset + dims)
                                                 : allocate(NUM_PE * k_pitch + 64, 64);
    std::vector<int8_t> q(static_cast<size_t>(pass.rows) * dims);
    std::vector<int8_t> key(static_cast<size_t>(NUM_PE) * dims);
    for (int r = 0; r < pass.rows; ++r)
      for (int d = 0; d < dims; ++d) {
        q[static_cast<size_t>(r) * dims + d] = value_s8(pattern, true);
        mem_[q_base + r * q_pitch + offset + d] = static_cast<uint8_t>(q[static_cast<size_t>(r) * dims + d]);
      }
    for (int p = 0; p < keys; ++p)
      for (int d = 0; d < dims; ++d) {
        key[static_cast<size_t>(p) * dims + d] = value_s8(pattern, false);
        mem_[k_base + p * k_pitch + offset + d] = static_cast<uint8_t>(key[static_cast<size_t>(p) * dims + d]);
      }
    for (int c = 0; c < count; ++c) {
      Command command;
      command.mode = kModeQk;
      command.bank = pass.bank;
      command.first = c == 0;
      command.last = c == count - 1;
      command.w_addr = k_base + offset + c * kHalf;
      command.w_pitch = k_pitch;
      command.x_addr = q_base + offset + c * kHalf;
      command.x_pitch = q_pitch;
      command.rows = pass.rows;
      command.rows_valid = pass.rows_valid;
      command.k_valid = std::min(kHalf, dims - c * kHalf);
      command.n_valid = keys;
      pass.commands.push_back(command);
    }
    fill_bias(pass, pass.commands[0], false, 0);
    for (int r = 0; r < pass.rows_valid; ++r)
      for (int p = 0; p < keys; ++p) {
        int64_t sum = 0;
        for (int d = 0; d < dims; ++d)
          sum += int64_t(q[static_cast<size_t>(r) * dims + d]) * key[static_cast<size_t>(p) * dims + d];
        pass.expect[static_cast<size_t>(r) * NUM_PE + p] = sum;
      }
  }

  // output dimensions are the elements, keys the lanes
  void build_av(Pass& pass, Pattern pattern, const HeadShape* shape) {
    int keys = options_.fixed_chunks || random_.chance(30) ? kHalf * chunks(3) : 1 + random_.below(3 * kHalf);
    if (shape) keys = shape->keys;
    int count = (keys + kHalf - 1) / kHalf;
    int dims = random_.chance(50) ? NUM_PE : 1 + random_.below(NUM_PE);
    if (shape) dims = std::min(shape->dims, NUM_PE);
    uint32_t v_offset = shape ? shape->offset : 4 * random_.below(9);
    uint32_t p_offset = shape ? shape->offset : 4 * random_.below(9);
    uint32_t v_pitch = pitch4(v_offset + NUM_PE);
    uint32_t p_pitch = pitch4(p_offset + count * kHalf);
    uint32_t p_base = shape && shape->stream_end ? place(shape->stream_end, pass.rows, p_pitch, p_offset + keys)
                                                 : allocate(pass.rows * p_pitch + 64, 64);
    uint32_t v_base = shape && shape->loader_end ? place(shape->loader_end, keys, v_pitch, v_offset + dims)
                                                 : allocate(count * kHalf * v_pitch + 64, 64);
    std::vector<uint8_t> prob(static_cast<size_t>(pass.rows) * keys);
    std::vector<int8_t> value(static_cast<size_t>(keys) * NUM_PE);
    for (int r = 0; r < pass.rows; ++r)
      for (int j = 0; j < keys; ++j) {
        prob[static_cast<size_t>(r) * keys + j] = value_u8(pattern);
        mem_[p_base + r * p_pitch + p_offset + j] = prob[static_cast<size_t>(r) * keys + j];
      }
    for (int j = 0; j < keys; ++j)
      for (int p = 0; p < dims; ++p) {
        value[static_cast<size_t>(j) * NUM_PE + p] = value_s8(pattern, false);
        mem_[v_base + j * v_pitch + v_offset + p] = static_cast<uint8_t>(value[static_cast<size_t>(j) * NUM_PE + p]);
      }
    for (int c = 0; c < count; ++c) {
      Command command;
      command.mode = kModeAv;
      command.bank = pass.bank;
      command.first = c == 0;
      command.last = c == count - 1;
      command.w_addr = v_base + c * kHalf * v_pitch + v_offset;
      command.w_pitch = v_pitch;
      command.x_addr = p_base + p_offset + c * kHalf;
      command.x_pitch = p_pitch;
      command.rows = pass.rows;
      command.rows_valid = pass.rows_valid;
      command.k_valid = std::min(kHalf, keys - c * kHalf);
      command.n_valid = dims;
      pass.commands.push_back(command);
    }
    fill_bias(pass, pass.commands[0], false, 0);
    for (int r = 0; r < pass.rows_valid; ++r)
      for (int p = 0; p < dims; ++p) {
        int64_t sum = 0;
        for (int j = 0; j < keys; ++j)
          sum += int64_t(prob[static_cast<size_t>(r) * keys + j]) * value[static_cast<size_t>(j) * NUM_PE + p];
        pass.expect[static_cast<size_t>(r) * NUM_PE + p] = sum;
      }
  }

  void idle_inputs() {
    dut_->abort_port = 0;
    dut_->tc_valid = 0;
    dut_->bank_free = 3;
    dut_->str_req_ready = 0;
    dut_->str_rsp_valid = 0;
    dut_->tld_req_ready = 0;
    dut_->tld_rsp_valid = 0;
  }

  void put_command(const Command& command) {
    dut_->tc_mode = command.mode;
    dut_->tc_bank = command.bank;
    dut_->tc_first = command.first;
    dut_->tc_last = command.last;
    dut_->tc_w_addr = command.w_addr;
    dut_->tc_w_pitch = command.w_pitch;
    dut_->tc_bias_en = command.bias_en;
    dut_->tc_bias_addr = command.bias_addr;
    dut_->tc_x_addr = command.x_addr;
    dut_->tc_x_pitch = command.x_pitch;
    dut_->tc_rows = command.rows;
    dut_->tc_rows_valid = command.rows_valid;
    dut_->tc_k_valid = command.k_valid;
    dut_->tc_n_valid = command.n_valid;
  }

  // lanes that are not enabled read as zero, bytes past the window are noise
  template <class Wide>
  void put_window(Wide& bus, int words, uint32_t addr, int bytes, unsigned lanes) {
    for (int w = 0; w < words; ++w) {
      uint32_t word = 0;
      for (int b = 0; b < 4; ++b) {
        int offset = 4 * w + b;
        uint8_t byte = offset >= bytes                  ? static_cast<uint8_t>(random_.next())
                       : ((lanes >> (offset / 8)) & 1) ? mem_[(addr + offset) % kSpadBytes]
                                                        : 0;
        word |= uint32_t(byte) << (8 * b);
      }
      bus[w] = word;
    }
  }

  // words of the window from the 8-byte boundary below addr that hold a byte
  // of [first, first + count)
  static unsigned lanes_of(uint32_t addr, int window, uint32_t first, uint32_t count) {
    uint32_t base = addr & ~7u;
    unsigned lanes = 0;
    for (int w = 0; w < window / 8; ++w) {
      uint32_t lo = base + 8 * w;
      if (count > 0 && lo < first + count && first < lo + 8) lanes |= 1u << w;
    }
    return lanes;
  }

  // reads of one command, written from the operand layout
  void expect_reads(const Command& command) {
    if (command.mode == kMode8x4) {
      int row_bytes = std::min(command.k_valid, PE_MULTS);
      for (int r = 0; r < command.rows_valid; ++r) {
        uint32_t addr = command.x_addr + r * command.x_pitch;
        str_expect_.push_back({addr & ~7u, false, lanes_of(addr, 32, addr & ~7u, row_bytes)});
      }
    } else {
      int row_bytes = std::min(command.k_valid, kHalf);
      for (int r = 0; r < command.rows_valid; ++r) {
        uint32_t addr = command.x_addr + r * command.x_pitch;
        str_expect_.push_back({addr & ~7u, false, lanes_of(addr, 32, addr, row_bytes)});
      }
    }
    int clip_n = std::min(command.n_valid, NUM_PE);
    if (command.mode == kMode8x4) {
      int reads = std::max(1, kTileBytes / 64);
      bool wide = kTileBytes > 32;
      for (int r = 0; r < reads; ++r) {
        uint32_t addr = command.w_addr + 64 * r;
        unsigned lanes = 0;
        for (int i = 0; i < NUM_PE * PE_MULTS; ++i) {
          if (i / PE_MULTS >= clip_n || i % PE_MULTS >= command.k_valid) continue;
          lanes |= lanes_of(addr, wide ? 64 : 32, (command.w_addr & ~7u) + i / 2, 1);
        }
        tld_expect_.push_back({addr & ~7u, wide, lanes});
      }
    } else if (command.mode == kModeQk) {
      for (int e = 0; e < clip_n; ++e) {
        uint32_t addr = command.w_addr + e * command.w_pitch;
        tld_expect_.push_back({addr & ~7u, false, lanes_of(addr, 32, addr, std::min(command.k_valid, kHalf))});
      }
    } else {
      bool wide = NUM_PE + 4 > 32;
      for (int j = 0; j < std::min(command.k_valid, kHalf); ++j) {
        uint32_t addr = command.w_addr + j * command.w_pitch;
        tld_expect_.push_back({addr & ~7u, wide, lanes_of(addr, wide ? 64 : 32, addr, clip_n)});
      }
    }
    if (command.bias_en) {
      int reads = std::max(1, NUM_PE * 4 / 64);
      bool wide = NUM_PE * 4 > 32;
      for (int r = 0; r < reads; ++r) {
        uint32_t addr = command.bias_addr + 64 * r;
        tld_expect_.push_back({addr & ~7u, wide, lanes_of(addr, wide ? 64 : 32, command.bias_addr, 4 * clip_n)});
      }
    }
  }

  void check_read(const char* port, std::deque<ExpectedRead>& queue, uint32_t addr, bool wide, unsigned lanes) {
    if (!report_->check(!queue.empty(), "%s read of 0x%06x with none expected", port, addr)) return;
    ExpectedRead want = queue.front();
    queue.pop_front();
    ++reads_checked_;
    if (lanes != (wide ? 0xffu : 0xfu)) ++partial_reads_;
    report_->check(addr == want.addr && wide == want.wide && lanes == want.lanes,
                   "%s read of 0x%06x wide %d lanes 0x%02x, expected 0x%06x wide %d lanes 0x%02x", port, addr,
                   wide, lanes, want.addr, want.wide, want.lanes);
    for (uint32_t fence : fences_) {
      for (int w = 0; w < 8; ++w) {
        uint32_t word = addr + 8 * w;
        if ((lanes >> w) & 1)
          report_->check(!(addr < fence && word >= fence), "%s read of 0x%06x enables the word at 0x%06x past 0x%06x",
                         port, addr, word, fence);
      }
    }
  }

  void drive_inputs() {
    uint64_t now = bench_.cycle();
    dut_->abort_port = abort_;

    // command producer, fields held until taken
    if (!tc_hold_ && !pending_commands_.empty() && !abort_) {
      if (gap_left_ > 0) {
        --gap_left_;
      } else {
        tc_hold_ = true;
      }
    }
    dut_->tc_valid = tc_hold_ && !abort_;
    if (tc_hold_) {
      put_command(pending_commands_.front());
    } else {
      Command noise;
      noise.mode = random_.below(3);
      noise.rows = 8;
      put_command(noise);
    }

    // bank state and delayed releases
    for (int b = 0; b < 2; ++b) {
      if (bank_state_[b] == kFull && release_at_[b] != 0 && now >= release_at_[b]) {
        bank_state_[b] = kFree;
        release_at_[b] = 0;
        release_log_.push_back({b, now});
      }
    }
    dut_->bank_free = (bank_state_[0] == kFree ? 1 : 0) | (bank_state_[1] == kFree ? 2 : 0);

    // scratchpad
    dut_->str_req_ready = str_ready_.next(random_, options_.str_ready, options_.stall_run);
    dut_->tld_req_ready = tld_ready_.next(random_, options_.tld_ready, options_.stall_run);
    dut_->str_rsp_valid = 0;
    dut_->tld_rsp_valid = 0;
    if (!str_reads_.empty() && str_reads_.front().due == now) {
      put_window(dut_->str_rsp_data, 8, str_reads_.front().addr, 32, str_reads_.front().lanes);
      dut_->str_rsp_valid = 1;
      str_reads_.pop_front();
    } else {
      put_window(dut_->str_rsp_data, 8, random_.below(kSpadBytes), 32, 0xff);
    }
    if (!tld_reads_.empty() && tld_reads_.front().due == now) {
      put_window(dut_->tld_rsp_data, 16, tld_reads_.front().addr, tld_reads_.front().bytes, tld_reads_.front().lanes);
      dut_->tld_rsp_valid = 1;
      tld_reads_.pop_front();
    } else {
      put_window(dut_->tld_rsp_data, 16, random_.below(kSpadBytes), 64, 0xff);
    }
  }

  // response cycle of a read accepted now, at least kLatency cycles later and
  // after the reads ahead of it
  uint64_t due(const std::deque<Read>& reads, uint64_t now) {
    uint64_t when = now + kLatency;
    if (options_.rsp_extra != 0 || options_.rsp_spread != 0)
      when += options_.rsp_extra + random_.below(options_.rsp_spread + 1);
    if (!reads.empty()) when = std::max(when, reads.back().due + 1);
    return when;
  }

  void sample() {
    uint64_t now = bench_.cycle();
    if (dut_->tc_valid && dut_->tc_ready) {
      expect_reads(pending_commands_.front());
      pending_commands_.pop_front();
      tc_hold_ = false;
      gap_left_ = options_.tc_gap ? random_.below(options_.tc_gap + 1) : 0;
      ++accepted_;
    }
    if (dut_->tc_loaded) {
      ++loaded_;
      loaded_log_.push_back(now);
    }
    if (dut_->str_req_valid && dut_->str_req_ready) {
      unsigned lanes = dut_->str_req_lanes;
      check_read("str", str_expect_, dut_->str_req_addr, false, lanes);
      str_reads_.push_back({due(str_reads_, now), dut_->str_req_addr, 32, lanes});
    }
    if (dut_->tld_req_valid && dut_->tld_req_ready) {
      unsigned lanes = dut_->tld_req_lanes & (dut_->tld_req_wide ? 0xffu : 0xfu);
      report_->check(lanes == dut_->tld_req_lanes, "tld narrow read of 0x%06x enables lanes 0x%02x",
                     dut_->tld_req_addr, dut_->tld_req_lanes);
      check_read("tld", tld_expect_, dut_->tld_req_addr, dut_->tld_req_wide, lanes);
      tld_reads_.push_back({due(tld_reads_, now), dut_->tld_req_addr, dut_->tld_req_wide ? 64 : 32, lanes});
    }
    if (dut_->busy) ++busy_cycles_;
    if (dut_->abort_port) return;

    if (dut_->ac_bias_valid) take_bias(now);
    if (dut_->ac_valid) take_row(now);
  }

  void take_bias(uint64_t now) {
    int bank = dut_->ac_bias_bank;
    if (!report_->check(bank_state_[bank] == kFree, "cycle %" PRIu64 ": biases into bank %d, which is not free", now, bank))
      return;
    if (!report_->check(!queued_passes_.empty(), "cycle %" PRIu64 ": bias handoff with no pass queued", now)) return;
    Pass pass = queued_passes_.front();
    queued_passes_.pop_front();
    report_->check(pass.bank == bank, "pass %d: biases to bank %d, expected %d", pass.id, bank, pass.bank);
    for (int p = 0; p < NUM_PE; ++p) {
      uint32_t got = dut_->ac_bias_data[p];
      if (!report_->check(got == pass.bias[p], "pass %d: bias %d is 0x%08x, expected 0x%08x", pass.id, p, got, pass.bias[p]))
        break;
    }
    bank_state_[bank] = kFilling;
    bias_log_.push_back({pass.id, now});
    std::fill(bank_data_[bank].begin(), bank_data_[bank].end(), 0xdeadbeefu);
    active_passes_.push_back(pass);
  }

  void take_row(uint64_t now) {
    if (!report_->check(!active_passes_.empty(), "cycle %" PRIu64 ": row with no pass started", now)) return;
    Pass& pass = active_passes_.front();
    int index = pass.rows_seen++;
    int command = index / pass.rows;
    int row = index % pass.rows;
    int count = static_cast<int>(pass.commands.size());
    int bank = dut_->ac_bank;
    bool first = command == 0;
    bool end = command == count - 1 && row == pass.rows - 1;
    report_->check(bank == pass.bank && bank_state_[bank] == kFilling,
                   "pass %d: row into bank %d (state %d)", pass.id, bank, bank_state_[bank]);
    report_->check(dut_->ac_row == row, "pass %d: row %d arrived as %d", pass.id, row, dut_->ac_row);
    report_->check(dut_->ac_first == first, "pass %d row %d: ac_first %d", pass.id, index, dut_->ac_first);
    report_->check(dut_->ac_end == end, "pass %d row %d: ac_end %d", pass.id, index, dut_->ac_end);
    for (int p = 0; p < NUM_PE; ++p) {
      uint32_t value = dut_->ac_data[p];
      uint32_t& slot = bank_data_[bank][row * NUM_PE + p];
      slot = first ? value : slot + value;
    }
    if (trace_ && rows_out_ != 0 && now != last_row_cycle_ + 1)
      std::printf("gap before cycle %" PRIu64 " (pass %d row %d)\n", now, pass.id, index);
    if (rows_out_ == 0) first_row_cycle_ = now;
    last_row_cycle_ = now;
    ++rows_out_;
    if (row < pass.rows_valid) ++real_rows_;
    if (!end) return;

    // bank full, compare and schedule its release
    int errors = 0;
    for (int r = 0; r < pass.rows && errors < 4; ++r)
      for (int p = 0; p < NUM_PE && errors < 4; ++p) {
        uint32_t want = static_cast<uint32_t>(pass.expect[static_cast<size_t>(r) * NUM_PE + p]);
        uint32_t got = bank_data_[bank][r * NUM_PE + p];
        if (!report_->check(got == want, "pass %d mode %d: row %d element %d is %d, expected %d", pass.id,
                            pass.mode, r, p, int32_t(got), int32_t(want)))
          ++errors;
      }
    ++passes_checked_;
    bank_state_[bank] = kFull;
    release_at_[bank] = now + 1 + options_.release_min +
                        (options_.release_max > options_.release_min
                             ? random_.below(options_.release_max - options_.release_min + 1)
                             : 0);
    active_passes_.pop_front();
  }

  static constexpr uint32_t kAllocEnd = 3u << 19;

  Vsmn_array* dut_;
  smn::Report* report_;
  smn::Bench<Vsmn_array> bench_;
  smn::Random random_;
  std::vector<uint8_t> mem_;
  Options options_;
  uint32_t alloc_next_ = 0;
  int next_pass_id_ = 0;
  int next_bank_ = 0;
  bool abort_ = false;

  std::deque<Command> pending_commands_;
  bool tc_hold_ = false;
  unsigned gap_left_ = 0;
  std::deque<Pass> queued_passes_;
  std::deque<Pass> active_passes_;
  std::deque<Read> str_reads_;
  std::deque<Read> tld_reads_;
  PortReady str_ready_;
  PortReady tld_ready_;
  std::deque<ExpectedRead> str_expect_;
  std::deque<ExpectedRead> tld_expect_;
  std::vector<uint32_t> fences_;
  uint64_t reads_checked_ = 0;
  uint64_t partial_reads_ = 0;
  BankState bank_state_[2] = {kFree, kFree};
  uint64_t release_at_[2] = {0, 0};
  std::vector<uint32_t> bank_data_[2] = {std::vector<uint32_t>(kRows * NUM_PE),
                                         std::vector<uint32_t>(kRows * NUM_PE)};
  std::vector<std::pair<int, uint64_t>> bias_log_;
  std::vector<std::pair<int, uint64_t>> release_log_;
  std::vector<uint64_t> loaded_log_;

  bool trace_ = getenv("ARRAY_TRACE") != nullptr;
  uint64_t passes_checked_ = 0;
  uint64_t rows_out_ = 0;
  uint64_t real_rows_ = 0;
  uint64_t busy_cycles_ = 0;
  uint64_t first_row_cycle_ = 0;
  uint64_t last_row_cycle_ = 0;
  uint64_t accepted_ = 0;
  uint64_t loaded_ = 0;
};

// keeps a few passes queued while the array runs
void feed(ArrayBench& bench, int passes, Pattern pattern, size_t depth) {
  int made = 0;
  while (bench.running() && (made < passes || bench.passes_in_flight() > 0 || bench.commands_waiting() > 0)) {
    if (made < passes && bench.passes_in_flight() < depth) {
      Pattern choice = pattern == kPatterns ? static_cast<Pattern>(bench.random().below(kPatterns)) : pattern;
      bench.add_pass(bench.random_mode(), choice);
      ++made;
    }
    bench.step();
  }
}

void check_counts(ArrayBench& bench, smn::Report& report) {
  report.check_eq(bench.loaded(), bench.accepted(), "tc_loaded pulses against accepted commands");
  report.check_eq(bench.busy_cycles(), bench.real_rows(), "busy cycles against rows below rows_valid");
}

void test_random(ArrayBench& bench, smn::Report& report) {
  bench.options() = Options{70, 70, 6, 40, 0, 7, false, 0, false};
  feed(bench, 200, kPatterns, 3);
  bench.run_until_drained(5000);
  check_counts(bench, report);
  report.check(bench.passes_checked() == 200, "%" PRIu64 " of 200 passes checked", bench.passes_checked());
}

// every mode with each extreme operand set, on a quiet port
void test_extremes(ArrayBench& bench, smn::Report& report) {
  bench.options() = Options{100, 100, 0, 4, 0, 7, false, 0, true};
  int made = 0;
  for (int mode = 0; mode < 3; ++mode)
    for (int pattern = kMax; pattern < kPatterns; ++pattern) {
      bench.add_pass(mode, static_cast<Pattern>(pattern));
      ++made;
      bench.run_until_drained(20000);
    }
  check_counts(bench, report);
  report.check(bench.passes_checked() == static_cast<uint64_t>(made), "%" PRIu64 " of %d passes checked",
               bench.passes_checked(), made);
}

// full passes back to back, so no row slot may be lost
void test_throughput(ArrayBench& bench, smn::Report& report) {
  const char* names[] = {"8x4", "qk", "av"};
  for (int mode = 0; mode < 3; ++mode) {
    bench.options() = Options{100, 100, 0, 0, 0, 1 << mode, true, 4, true};
    for (int pass = 0; pass < 6; ++pass) bench.add_pass(mode, kRandom);
    bench.reset_measurements();
    bench.run_until_drained(20000);
    uint64_t span = bench.last_row_cycle() - bench.first_row_cycle() + 1;
    std::printf("throughput %s: %" PRIu64 " rows in %" PRIu64 " cycles, %.3f rows per cycle\n", names[mode],
                bench.rows_out(), span, double(bench.rows_out()) / double(span));
    report.check(bench.rows_out() == 6 * 4 * kRows, "%s: %" PRIu64 " rows out", names[mode], bench.rows_out());
    report.check(span == bench.rows_out(), "%s: %" PRIu64 " rows took %" PRIu64 " cycles", names[mode],
                 bench.rows_out(), span);
  }
  check_counts(bench, report);
}

// hidden 64 and sequence 64, where each bank drains for as long as it took to
// fill, so the tile of pass 2 is loaded while bank 0 drains and its biases wait
void test_pending_bias(ArrayBench& bench, smn::Report& report) {
  int chunk_count = std::max(1, 64 / PE_MULTS);
  unsigned drain = static_cast<unsigned>(chunk_count * kRows);
  bench.options() = Options{100, 100, 0, drain, drain, 1, true, chunk_count, true};
  for (int pass = 0; pass < 4; ++pass) bench.add_pass(kMode8x4, kRandom);
  bench.run_until_drained(20000);
  for (int pass = 2; pass < 4; ++pass) {
    int bank = pass % 2;
    uint64_t release = bench.release_cycle(bank, static_cast<size_t>(pass / 2 - 1));
    uint64_t handoff = bench.bias_cycle(pass);
    uint64_t loaded = bench.loaded_cycle(static_cast<size_t>(pass * chunk_count));
    std::printf("pass %d: tile loaded at %" PRIu64 ", bank %d released at %" PRIu64
                ", biases handed over at %" PRIu64 "\n",
                pass, loaded, bank, release, handoff);
    report.check(loaded != 0 && loaded < release, "pass %d: tile loaded at %" PRIu64 ", not before the release at %" PRIu64,
                 pass, loaded, release);
    report.check(release != 0 && handoff > release, "pass %d: biases at %" PRIu64 " before the release at %" PRIu64,
                 pass, handoff, release);
  }
  check_counts(bench, report);
  report.check(bench.passes_checked() == 4, "%" PRIu64 " of 4 passes checked", bench.passes_checked());
}

// abort and reset in mid-traffic, then clean passes
void test_abort(ArrayBench& bench, smn::Report& report) {
  for (int round = 0; round < 6 && bench.running(); ++round) {
    bench.options() = Options{60, 60, 4, 20, 0, 7, false, 0, false};
    for (int pass = 0; pass < 3; ++pass) bench.add_pass(bench.random_mode(), kPatterns);
    uint64_t stop = bench.cycle() + 20 + bench.random().below(200);
    while (bench.running() && bench.cycle() < stop) bench.step();
    if (round % 2 == 0) {
      bench.set_abort(true);
      unsigned hold = 1 + bench.random().below(8);
      for (unsigned i = 0; i < hold; ++i) bench.step();
      bench.drop_traffic(true);
      bench.set_abort(false);
      for (int i = 0; i < 6; ++i) bench.step();
    } else {
      bench.reset();
    }
    uint64_t before = bench.passes_checked();
    for (int pass = 0; pass < 2; ++pass) bench.add_pass(bench.random_mode(), kRandom);
    bench.run_until_drained(10000);
    report.check(bench.passes_checked() == before + 2, "round %d: passes after the %s were not all checked", round,
                 round % 2 == 0 ? "abort" : "reset");
  }
}

// heads that start mid-word, head sizes 4, 36 and 64, and operands whose
// last row ends at the end of a scratchpad group, so that no lane past the
// head or past the group may be enabled
void test_heads(ArrayBench& bench, smn::Report& report) {
  bench.options() = Options{100, 100, 0, 4, 0, 7, false, 0, true};
  const int sizes[] = {4, 36, 64};
  const uint32_t offsets[] = {4, 12, 0, 8};
  const int modes[] = {kModeQk, kModeAv};
  int made = 0;
  int group = 1;
  for (int size : sizes)
    for (uint32_t offset : offsets)
      for (int end = 0; end < 3; ++end)
        for (int mode : modes) {
          HeadShape shape;
          shape.dims = size;
          shape.keys = size;
          shape.offset = offset;
          uint32_t boundary = 0x20000u * static_cast<uint32_t>(group);
          group = group % 7 + 1;
          if (end == 1) shape.stream_end = boundary;
          if (end == 2) shape.loader_end = boundary;
          if (end != 0) bench.add_fence(boundary);
          bench.reset_alloc();
          bench.add_pass(mode, kRandom, &shape);
          ++made;
          bench.run_until_drained(20000);
        }
  check_counts(bench, report);
  report.check(bench.passes_checked() == static_cast<uint64_t>(made), "%" PRIu64 " of %d passes checked",
               bench.passes_checked(), made);
  std::printf("reads checked %" PRIu64 ", with some lanes off %" PRIu64 "\n", bench.reads_checked(),
              bench.partial_reads());
  report.check(bench.partial_reads() > 0, "no read left a lane off");
}

// a scratchpad with request buffers: ready stalls that ignore valid and
// responses later than the minimum, in random traffic, around aborts and in
// full passes at a fixed longer latency
void test_latency(ArrayBench& bench, smn::Report& report) {
  bench.options() = Options{70, 70, 6, 40, 0, 7, false, 0, false, 6, 0, 12};
  feed(bench, 100, kPatterns, 3);
  bench.run_until_drained(20000);
  check_counts(bench, report);
  report.check(bench.passes_checked() == 100, "%" PRIu64 " of 100 passes checked", bench.passes_checked());

  size_t late_reads = 0;
  for (int round = 0; round < 6 && bench.running(); ++round) {
    bench.options() = Options{60, 60, 4, 20, 0, 7, false, 0, false, 4, 0, round % 2 ? 40u : 10u};
    for (int pass = 0; pass < 3; ++pass) bench.add_pass(bench.random_mode(), kPatterns);
    uint64_t stop = bench.cycle() + 20 + bench.random().below(200);
    while (bench.running() && bench.cycle() < stop) bench.step();
    bench.set_abort(true);
    unsigned hold = 1 + bench.random().below(8);
    for (unsigned i = 0; i < hold; ++i) bench.step();
    late_reads += bench.reads_in_flight();
    bench.drop_traffic(true);
    bench.set_abort(false);
    uint64_t before = bench.passes_checked();
    for (int pass = 0; pass < 2; ++pass) bench.add_pass(bench.random_mode(), kRandom);
    bench.run_until_drained(20000);
    report.check(bench.passes_checked() == before + 2, "round %d: passes after the abort were not all checked",
                 round);
  }
  std::printf("reads returned after their abort %zu\n", late_reads);
  report.check(late_reads > 0, "no read of an aborted pass returned after the abort");

  bench.reset_command_counts();

  // Each stream row holds its buffer entry from the read until it is taken,
  // two cycles past the response, so the buffer of kLatency + 5 entries gives
  // a row per cycle up to a latency of kLatency + 3, and as many rows per
  // latency plus two as it has entries beyond.
  const char* names[] = {"8x4", "qk", "av"};
  const double entries = kLatency + 5;
  for (unsigned extra = 1; extra <= 5 && bench.running(); ++extra) {
    for (int mode = 0; mode < 3; ++mode) {
      bench.options() = Options{100, 100, 0, 0, 0, 1 << mode, true, 4, true, 0, extra, 0};
      for (int pass = 0; pass < 6; ++pass) bench.add_pass(mode, kRandom);
      bench.reset_measurements();
      bench.run_until_drained(20000);
      uint64_t span = bench.last_row_cycle() - bench.first_row_cycle() + 1;
      double rate = double(bench.rows_out()) / double(span);
      double floor = std::min(1.0, entries / double(kLatency + extra + 2));
      std::printf("latency %u, %s: %" PRIu64 " rows in %" PRIu64 " cycles, %.3f rows per cycle\n",
                  kLatency + extra, names[mode], bench.rows_out(), span, rate);
      report.check(bench.rows_out() == 6 * 4 * kRows, "latency %u, %s: %" PRIu64 " rows out", kLatency + extra,
                   names[mode], bench.rows_out());
      report.check(rate >= floor * 0.98, "latency %u, %s: %.3f rows per cycle, expected at least %.3f",
                   kLatency + extra, names[mode], rate, floor);
    }
  }
  check_counts(bench, report);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vsmn_array>(context.get());
  smn::Report report(context.get(), "array");
  std::string test = smn::plusarg_str(context.get(), "scenario", "random");

  ArrayBench bench(context.get(), dut.get(), &report);
  bench.reset();
  report.check(dut->idle, "not idle after reset");

  if (test == "random") {
    test_random(bench, report);
  } else if (test == "extremes") {
    test_extremes(bench, report);
  } else if (test == "throughput") {
    test_throughput(bench, report);
  } else if (test == "pending_bias") {
    test_pending_bias(bench, report);
  } else if (test == "abort") {
    test_abort(bench, report);
  } else if (test == "heads") {
    test_heads(bench, report);
  } else if (test == "latency") {
    test_latency(bench, report);
  } else {
    report.fail("unknown scenario %s", test.c_str());
  }
  report.check(!bench.running() || dut->idle, "not idle at the end");
  dut->final();
  return report.finish();
}
