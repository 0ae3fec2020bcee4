# request pins of the scratchpad
# The request inputs and the ready output of each port are kept together on
# the left edge of the corridor, because the path from a request to its
# ready output holds both port budgets and must not cross the die twice.
set request_fields {valid ready addr write wide lanes wstrb}
set request_count 0
foreach port {str tld rqr rqw smx lnm dmar dmaw erw} {
  set pins {}
  foreach field $request_fields {
    foreach pin [get_ports -quiet ${port}_req_${field}*] {
      lappend pins [get_name $pin]
    }
  }
  set_io_pin_constraint -pin_names $pins -region left:344-456 -group
  incr request_count [llength $pins]
}
puts "scratchpad request pins constrained: $request_count"

# clock pin
# The clock enters at the middle of the lower edge, as near the centre of
# the die as a pin can be, so the longest branch of the tree stays short.
set_io_pin_constraint -pin_names clk -region bottom:449-469
