#ifndef SMN_TRACE_H
#define SMN_TRACE_H

#include <cstdint>
#include <vector>

namespace smn {

// Records that the top-level checker sends through smn_top_trace(). A build
// without the checker, such as a netlist, records nothing, so a test that
// relies on the trace must fail on an empty one.
enum TraceKind : unsigned {
  kTraceAbort = 0,
  kTraceSmxRead = 1,
  kTraceLnmRead = 2,
  kTraceEventWaits = 3,
  kTraceRqwWrite = 4,
};

struct TraceRecord {
  uint64_t cycle = 0;
  unsigned kind = 0;
  uint32_t address = 0;
};

struct TopTrace {
  uint64_t cycle = 0;
  std::vector<TraceRecord> records;
  // cycles in which an event waited at a full error-manager queue
  uint64_t event_waits = 0;
};

TopTrace& top_trace();

}  // namespace smn

#endif
