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

// Records of the grant monitor bound beside the checker, sent through
// smn_grant_trace() only in runs with +grant_trace.
enum GrantKind : unsigned {
  kGrantRequest = 0,
  kGrantResponse = 1,
  kGrantWack = 2,
  kGrantState = 3,
  kGrantAxi = 4,
};

enum GrantPort : unsigned {
  kPortStr = 0,
  kPortTld = 1,
  kPortRqr = 2,
  kPortRqw = 3,
  kPortSmx = 4,
  kPortLnm = 5,
  kPortDmaw = 6,
  kPortDmar = 7,
  kPortErw = 8,
  kPorts = 9,
};

// request detail: enabled lanes, a write, 64 bytes wide
constexpr uint32_t kGrantLanes = 0xff;
constexpr uint32_t kGrantWrite = 0x100;
constexpr uint32_t kGrantWide = 0x200;
// state detail, sampled at the clock edge
constexpr uint32_t kStateEngineRstN = 1;
constexpr uint32_t kStateResetting = 2;
constexpr uint32_t kStateAbort = 4;
constexpr uint32_t kStateSweepDone = 8;
constexpr uint32_t kStateResetRequest = 16;
constexpr uint32_t kStateRstN = 0x100;
// AXI detail: transfers of the memory port, addresses presented anew, and
// transfers of the register port
constexpr uint32_t kAxiAr = 1;
constexpr uint32_t kAxiAw = 2;
constexpr uint32_t kAxiW = 4;
constexpr uint32_t kAxiR = 8;
constexpr uint32_t kAxiB = 0x10;
constexpr uint32_t kAxiArPresented = 0x20;
constexpr uint32_t kAxiAwPresented = 0x40;
constexpr uint32_t kAxiMemory = 0x1f;
constexpr uint32_t kAxiLite = 0x1f00;

struct GrantRecord {
  uint64_t cycle = 0;
  unsigned kind = 0;
  unsigned port = 0;
  uint32_t address = 0;
  uint32_t detail = 0;
};

struct TopTrace {
  uint64_t cycle = 0;
  std::vector<TraceRecord> records;
  // cycles in which an event waited at a full error-manager queue
  uint64_t event_waits = 0;
  std::vector<GrantRecord> grants;
  // the monitor's state as it changes, ahead of the next clock edge
  uint32_t state = 0;
};

TopTrace& top_trace();

}  // namespace smn

#endif
