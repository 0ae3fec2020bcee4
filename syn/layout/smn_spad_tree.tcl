# clock tree trial on a placed scratchpad
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# corners
define_corners WC BC
foreach {corner process} {WC SS BC FF} {
  foreach lib [list AO_RVT_${process}_nldm_211120.lib.gz INVBUF_RVT_${process}_nldm_220122.lib.gz \
      OA_RVT_${process}_nldm_211120.lib.gz SIMPLE_RVT_${process}_nldm_211120.lib.gz \
      SEQ_RVT_${process}_nldm_220123.lib] {
    read_liberty -corner $corner $lib_dir/asap7sc7p5t_$lib
  }
  read_liberty -corner $corner $lib_dir/fakeram7_2048x39.lib
}

# placement
read_db $::env(TREE_PLACEMENT)/3_place.odb
read_sdc $::env(TREE_PLACEMENT)/3_place.sdc
source $platform/setRC.tcl
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
if { [info exists ::env(TREE_CLOCK_LAYERS)] && $::env(TREE_CLOCK_LAYERS) ne "" } {
  set_routing_layers -clock $::env(TREE_CLOCK_LAYERS)
}

# tree
repair_clock_inverters
clock_tree_synthesis {*}$::env(TREE_OPTIONS)
estimate_parasitics -placement
report_cts

# latency, skew and slack before repair
foreach corner {WC BC} {
  report_clock_latency -corner $corner
  report_clock_skew -corner $corner
  report_clock_skew -hold -corner $corner
  puts "setup $corner: [format %.1f [sta::worst_slack -max -corner $corner]]"
  puts "hold $corner: [format %.1f [sta::worst_slack -min -corner $corner]]"
}
