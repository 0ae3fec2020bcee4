proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $default
}

# expand a file list into sources, include folders and parameters
proc read_list {path sources_var includes_var parameters_var} {
  upvar 1 $sources_var sources
  upvar 1 $includes_var includes
  upvar 1 $parameters_var parameters
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all -line {//.*$} $text "" text
  set words [regexp -all -inline {\S+} $text]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      read_list [lindex $words $index] sources includes parameters
    } elseif {$word eq "-G"} {
      incr index
      lappend parameters [lindex $words $index]
    } elseif {[string match "-G?*" $word]} {
      lappend parameters [string range $word 2 end]
    } elseif {$word eq "--top" || $word eq "-top"} {
      incr index
    } elseif {[string match "+incdir+*" $word]} {
      foreach folder [split [string range $word 8 end] "+"] {
        if {$folder ne "" && [lsearch -exact $includes $folder] < 0} {
          lappend includes $folder
        }
      }
    } elseif {[lsearch -exact $sources $word] < 0} {
      lappend sources $word
    }
  }
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
file mkdir $out

# libraries
foreach lib [setting SYNTH_LIBS] {
  read_liberty $lib
}
set dont_use [setting SYNTH_DONT_USE none]
if {$dont_use ne "none"} {
  set_dont_use $dont_use
}
set_thread_count [setting SYNTH_THREADS 1]

# design
set sources {}
set includes {}
set parameters {}
read_list [setting SYNTH_LIST] sources includes parameters
set read_options [list -top $top -ignore_assertions]

# modules missing from the lists are looked up in the include folders, as
# the lint does
foreach folder $includes {
  lappend read_options -include $folder -library_dir $folder
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}

# the only reset is synchronous, and the sequential library's cell with
# asynchronous set and clear is barred, so rst_n reaches data pins alone
set_reset_inputs rst_n
set_reset_gates -where_needed
set_design_rules -same_polarity -no_loops
read_rtl {*}$read_options {*}$sources
read_sdc [setting SYNTH_SDC]

# the inner stages guide the equivalence check of the layout
set stages [setting SYNTH_STAGES none]
if {$stages ne "none"} {
  synthesize -stages $stages
} else {
  synthesize
}

# results
write_netlist $out/$top.v
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 200 -format end > $out/endpoints.txt
report_checks -path_count 200 -format end -from [all_registers -clock_pins] \
  > $out/register_endpoints.txt
report_checks -path_count 20 > $out/paths.txt

# worst endpoint of each top-level instance, at register data pins, over every
# start point and then from registers alone
set instances {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  set dot [string first . $name]
  if {$dot > 0} {
    dict set instances [string range $name 0 [expr {$dot - 1}]] 1
  }
}
set summary [open $out/instance_endpoints.txt w]
foreach instance [lsort [dict keys $instances]] {
  set pins [get_pins -quiet $instance.*/D]
  if {[llength $pins] == 0} {
    continue
  }
  report_checks -path_count 1 -format end -to $pins > $out/instance.tmp
  report_checks -path_count 1 -format end -from [all_registers -clock_pins] -to $pins \
    > $out/instance_register.tmp
  foreach {kind file} [list all $out/instance.tmp register $out/instance_register.tmp] {
    set channel [open $file r]
    foreach line [split [read $channel] "\n"] {
      if {[string match "Endpoint*" $line]} {
        puts $summary "$instance $kind $line"
      }
    }
    close $channel
    file delete $file
  }
}
close $summary
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.txt
report_check_types > $out/design_rules.txt
