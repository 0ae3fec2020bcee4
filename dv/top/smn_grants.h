#ifndef SMN_GRANTS_H
#define SMN_GRANTS_H

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "smn_env.h"
#include "smn_trace.h"

namespace smn {

inline const char* const kPortNames[kPorts] = {"str", "tld", "rqr", "rqw", "smx", "lnm", "dmaw", "dmar", "erw"};

inline bool grant_trace_on(Env& env) {
  return env.report().check(!top_trace().grants.empty(), "the grant monitor sent no record; run with +grant_trace");
}

inline bool is_read(const GrantRecord& record) {
  if (record.kind != kGrantRequest || (record.detail & kGrantWrite)) return false;
  return record.port != kPortRqw && record.port != kPortDmaw && record.port != kPortErw;
}

// the scratchpad words a request covers, in address order
inline std::vector<uint32_t> request_words(const GrantRecord& record) {
  std::vector<uint32_t> words;
  if (record.address >= kSpadParamBase) {
    words.push_back(record.address);
    return words;
  }
  for (unsigned lane = 0; lane < 8; ++lane) {
    if (record.detail & (1u << lane)) words.push_back(record.address + 8 * lane);
  }
  return words;
}

inline bool engine_in_reset(uint32_t state) { return (state & kStateRstN) && !(state & kStateEngineRstN); }

// Every read accepted from mark on, paired with its response. Responses come
// back in request order on each port, so the oldest read of the port that
// has not returned owns the next response. A planted word is bad from the
// cycle of its flip until a write to it is accepted, and a read accepted
// in that time finds it.
struct TracedRead {
  GrantRecord request;
  uint64_t returned = 0;
  bool poison = false;
  std::vector<uint32_t> bad;
};

struct ReadTrace {
  std::vector<TracedRead> reads;
  unsigned unmatched = 0;
  // reads still out when the engine reset fell, and the cycles it fell
  unsigned pending_at_reset = 0;
  std::vector<uint64_t> resets;
  // planted words written while bad by a port that may merge lanes
  std::set<uint32_t> merged;
};

using Planted = std::map<uint32_t, uint64_t>;

inline ReadTrace trace_reads(size_t mark, const Planted& planted = {}) {
  const std::vector<GrantRecord>& grants = top_trace().grants;
  ReadTrace trace;
  std::deque<size_t> open[kPorts];
  std::set<uint32_t> written;
  bool in_reset = false;
  for (size_t i = mark; i < grants.size(); ++i) {
    const GrantRecord& record = grants[i];
    if (record.kind == kGrantState) {
      bool now_reset = engine_in_reset(record.detail);
      if (now_reset && !in_reset) {
        trace.resets.push_back(record.cycle);
        for (auto& queue : open) {
          trace.pending_at_reset += static_cast<unsigned>(queue.size());
          queue.clear();
        }
      }
      in_reset = now_reset;
    } else if (record.kind == kGrantRequest) {
      std::vector<uint32_t> bad;
      for (uint32_t word : request_words(record)) {
        auto flip = planted.find(word);
        if (flip != planted.end() && record.cycle >= flip->second && !written.count(word)) bad.push_back(word);
      }
      if (is_read(record)) {
        open[record.port].push_back(trace.reads.size());
        trace.reads.push_back({record, 0, false, bad});
        continue;
      }
      bool merges = record.port == kPortRqw || record.port == kPortSmx || record.port == kPortLnm;
      for (uint32_t word : bad) {
        written.insert(word);
        if (merges) trace.merged.insert(word);
      }
    } else if (record.kind == kGrantResponse) {
      if (open[record.port].empty()) {
        ++trace.unmatched;
        continue;
      }
      TracedRead& read = trace.reads[open[record.port].front()];
      open[record.port].pop_front();
      read.returned = record.cycle;
      read.poison = record.detail != 0;
    }
  }
  return trace;
}

// the unit that logs a double-bit error found by a read of a port
inline uint8_t reader_unit(unsigned port) {
  switch (port) {
    case kPortStr:
    case kPortTld:
      return kUnitArray;
    case kPortRqr:
      return kUnitRequant;
    case kPortSmx:
      return kUnitSoftmax;
    case kPortLnm:
      return kUnitLayernorm;
    default:
      return kUnitDma;
  }
}

// Every accepted read returns exactly once, before an engine reset falls,
// with poison exactly when it found a bad word. Every bad word a read found
// is logged as ECC_DOUBLE with the reader's unit, once for each such read,
// whether the read was accepted before or after an abort, and no planted
// word is logged otherwise. Returns the words found, in acceptance order.
inline std::vector<uint32_t> check_accounting(Env& env, const ReadTrace& trace, const Planted& planted,
                                       const std::vector<FaultEntry>& entries, const char* what) {
  env.report().check(trace.unmatched == 0, "%s: %u read responses with no read accepted on their port", what, trace.unmatched);
  env.report().check(trace.pending_at_reset == 0, "%s: %u accepted reads had not returned when the engine reset fell", what,
                     trace.pending_at_reset);
  unsigned missing = 0;
  std::vector<uint32_t> found;
  std::map<std::pair<uint32_t, uint8_t>, int> balance;
  for (const TracedRead& read : trace.reads) {
    bool returned = read.returned != 0;
    if (!returned && missing++ < 4) {
      std::printf("  %s read of 0x%05x accepted at cycle %" PRIu64 " never returned\n", kPortNames[read.request.port],
                  read.request.address, read.request.cycle);
    }
    if (!returned) continue;
    env.report().check(read.poison == !read.bad.empty(),
                       "%s: %s read of 0x%05x accepted at cycle %" PRIu64 " returned at %" PRIu64 " with poison %d, expected %d", what,
                       kPortNames[read.request.port], read.request.address, read.request.cycle, read.returned, read.poison,
                       !read.bad.empty());
    for (uint32_t word : read.bad) {
      found.push_back(word);
      ++balance[{word, reader_unit(read.request.port)}];
    }
  }
  env.report().check(missing == 0, "%s: %u accepted reads never returned", what, missing);
  for (const FaultEntry& entry : entries) {
    uint32_t word = static_cast<uint32_t>(entry.address);
    if (entry.code != kEvEccDouble || !planted.count(word) || trace.merged.count(word)) continue;
    --balance[{word, entry.unit}];
  }
  for (const auto& item : balance) {
    if (trace.merged.count(item.first.first)) continue;
    env.report().check(item.second == 0, "%s: word 0x%05x of unit %u logged %d times %s than its reads found it", what,
                       item.first.first, item.first.second, std::abs(item.second), item.second > 0 ? "fewer" : "more");
  }
  return found;
}

inline uint64_t first_state_cycle(size_t mark, uint32_t bits, bool set) {
  const std::vector<GrantRecord>& grants = top_trace().grants;
  for (size_t i = mark; i < grants.size(); ++i) {
    if (grants[i].kind == kGrantState && ((grants[i].detail & bits) == bits) == set) return grants[i].cycle;
  }
  return 0;
}

}  // namespace smn

#endif
