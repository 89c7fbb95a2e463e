# Worst setup and hold slack of a finished layout at one corner, on the
# extracted parasitics, written to 6_corners_<corner>.rpt beside the flow's
# reports. The corner is the only one in CORNERS, so that the virtual I/O
# clocks follow the clock tree of that corner alone. With both corners loaded
# they take one latency that spans the two trees, and every port path reads
# the difference between the trees worse than it is.

set corner [lindex $::env(CORNERS) 0]

# The written constraints name the WC library of the input driver, which is
# not read at BC, so the driver is taken from the corner's own library.
set source [open $::env(RESULTS_DIR)/6_final.sdc]
set constraints [read $source]
close $source
regsub -all -- {-library \S+ } $constraints {} constraints
set target [open $::env(RESULTS_DIR)/6_corners_$corner.sdc w]
puts -nonewline $target $constraints
close $target

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_corners_$corner.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/6_corners_$corner.rpt w]
puts $report "corner $corner setup [format %.1f [worst_slack -max]]"
puts $report "corner $corner hold [format %.1f [worst_slack -min]]"

# UNROUTED NETS
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# CROSSINGS
# Each crossing group of the front-end port under its delay limit, with the
# flops that its bound must cover and the number that a bounded path reaches:
# the first synchronizer flop of every pointer bit, and every storage register.
if {[llength [get_clocks -quiet fe_clk]] > 0} {
  set core_clocks [get_clocks {core_clk core_io}]
  set crossings [list \
    read_pointer [get_clocks core_clk] [get_cells u_fifo.u_rd_ptr_sync.meta_r*] to \
    write_pointer [get_clocks fe_clk] [get_cells u_fifo.u_wr_ptr_sync.meta_r*] to \
    storage_read [get_cells u_fifo.mem_r*] $core_clocks from]
  foreach {group from to side} $crossings {
    set flops [expr {$side eq "to" ? $to : $from}]
    set covered 0
    set worst ""
    foreach flop $flops {
      if {$side eq "to"} {
        set ends [find_timing_paths -from $from -to $flop -path_delay max -group_path_count 1]
      } else {
        set ends [find_timing_paths -from $flop -to $to -path_delay max -group_path_count 1]
      }
      set bounded 0
      foreach end $ends {
        if {[$end is_path_delay]} {
          set bounded 1
          set slack [sta::time_sta_ui [$end slack]]
          if {$worst eq "" || $slack < $worst} {
            set worst $slack
          }
        }
      }
      incr covered $bounded
    }
    if {$worst ne ""} {
      set worst [format %.1f $worst]
    } else {
      set worst none
    }
    puts $report "crossing $corner $group $covered [llength $flops] $worst"
  }
  report_checks -path_delay max -format full_clock_expanded -from [get_clocks core_clk] -to [get_clocks fe_clk]
  report_checks -path_delay max -format full_clock_expanded -from [get_clocks fe_clk] -to $core_clocks
}
close $report

# WORST PATHS
# Printed to the log, so that a miss is named with its path.
report_checks -path_delay max -format full_clock_expanded
report_checks -path_delay min -format full_clock_expanded
