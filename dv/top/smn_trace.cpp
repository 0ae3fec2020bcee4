#include "smn_trace.h"

namespace smn {

TopTrace& top_trace() {
  static TopTrace trace;
  return trace;
}

}  // namespace smn

extern "C" void smn_top_trace(int kind, int address) {
  smn::TopTrace& trace = smn::top_trace();
  if (kind == smn::kTraceEventWaits) {
    ++trace.event_waits;
    return;
  }
  trace.records.push_back({trace.cycle, static_cast<unsigned>(kind), static_cast<uint32_t>(address)});
}

extern "C" void smn_grant_trace(int kind, int port, int address, int detail) {
  smn::TopTrace& trace = smn::top_trace();
  trace.grants.push_back({trace.cycle, static_cast<unsigned>(kind), static_cast<unsigned>(port),
                          static_cast<uint32_t>(address), static_cast<uint32_t>(detail)});
}

extern "C" void smn_grant_state(int state) { smn::top_trace().state = static_cast<uint32_t>(state); }
