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
