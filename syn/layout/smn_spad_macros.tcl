# macro columns of the scratchpad
# A unit is a mirrored macro column, a channel for the bank logic and a plain
# column, so both macros of a bank face the channel with their pins. Each lane
# fills two units, groups 0 to 3 and 4 to 7, two macro rows below and two
# above a corridor that holds the ports and the grant. The last unit holds
# the parameter store. Rows are 2.16 um apart, the least common step of the
# rows and the M4 tracks, so the macro pins stay on tracks. Units are one
# site wider than their macros and channel, so the columns placed back to
# back on the site grid never overlap.
set macro_width 20.33
set channel 12.96
set site 0.054
set margin 2.16
set unit_width [expr {2 * $macro_width + $channel + 2 * $site}]
set row_y {2.16 172.80 460.08 630.72}

set placed 0
foreach inst [[ord::get_db_block] getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { [regexp {g_group\\?\[([0-7])\\?\]\.g_bank\\?\[([0-7])\\?\]\..*g_col\\?\[([01])\\?\]} \
      $name -> group lane column] } {
    set unit [expr {2 * $lane + $group / 4}]
    set y [lindex $row_y [expr {$group % 4}]]
  } elseif { [regexp {u_param_bank\..*g_col\\?\[([01])\\?\]} $name -> column] } {
    set unit 16
    set y [lindex $row_y 2]
  } else {
    error "no place for macro $name"
  }
  set x [expr {ceil(($margin + $unit * $unit_width) / $site) * $site}]
  if { $column == 0 } {
    set orientation MY
  } else {
    set orientation R0
    set x [expr {floor(($x + $macro_width + $channel) / $site) * $site}]
  }
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation -exact
  incr placed
}
puts "scratchpad macros placed: $placed"
