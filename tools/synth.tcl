# Synthesis of one build at the ASAP7 slow corner, run as:
#   gatesyn tools/synth.tcl ROOT BUILD OUT THREADS MEMORY_BITS [TRIES]
# TRIES builds from as many seeds and keeps the one that rates best by the layout estimate
# (synthesize -tries); without it the script builds once, from the default seed.

lassign $argv root build out threads memory_bits tries

set top mls_gnss
set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set lef_dir $platform/lef

# SOURCE LISTS
proc read_list {path} {
  set folder [file dirname $path]
  set words {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-*" $line]} {
      lappend words $line
    } else {
      lappend words [file join $folder $line]
    }
  }
  close $channel
  return $words
}

set sources [read_list $root/rtl/mls_gnss.f]
set parameters {}
foreach word [read_list $root/rtl/builds/$build.f] {
  if {[regexp {^-G(\w+)=(.*)$} $word -> name value]} {
    lappend parameters -parameter $name=$value
  } else {
    error "unexpected word in build list: $word"
  }
}

# MACROS
# The RAM wrappers instantiate these by name. Each is a cell of its own Liberty
# file, so it stays a black box, and its behavioural model is never read.
set macros {}
foreach path [lsort [glob $root/rtl/macros/*.sv]] {
  lappend macros [file rootname [file tail $path]]
}

# LIBRARIES
# Standard cells first, because the first file sets the time unit (ps)
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}
set macro_libs {}
set macro_lefs {}
foreach macro $macros {
  lappend macro_libs $lib_dir/$macro.lib
  lappend macro_lefs $lef_dir/$macro.lef
}

read_liberty {*}$cell_libs {*}$macro_libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
read_lef -tech $lef_dir/asap7_tech_1x_201209.lef
read_lef -library $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef {*}$macro_lefs

# DESIGN
set_thread_count $threads
set_memory_limit $memory_bits
set_design_rules -same_polarity
read_rtl -top $top {*}$parameters {*}$sources
read_sdc $root/syn/mls_gnss.sdc

if {$tries eq "" || $tries == 1} {
  synthesize
} else {
  synthesize -tries $tries
}

# RESULTS
write_netlist $out/$top.v
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_checks -path_count 10 -digits 1 > $out/paths.rpt
report_checks -path_count 200 -format end -digits 1 > $out/endpoints.rpt
report_checks -no_wires -path_count 10 -digits 1 > $out/paths_pins.rpt
report_checks -no_wires -path_count 200 -format end -digits 1 > $out/endpoints_pins.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_check_types -max_slew -max_capacitance -max_fanout > $out/design_rules.rpt

# CROSSINGS
# The write pointer and the storage read of each front-end port under their
# delay limits: a line for each synchronizer flop and one for the storage,
# with the slack of the worst bounded path, or none
proc crossing_slack {out args} {
  report_checks {*}$args -format end -digits 1 > $out/crossing_path.rpt
  set channel [open $out/crossing_path.rpt r]
  set path [read $channel]
  close $channel
  file delete $out/crossing_path.rpt
  set slack none
  regexp {^Endpoint \S+, slack (-?[0-9.]+),} $path -> slack
  return $slack
}

set crossing [open $out/crossing.rpt w]
foreach band {l1 l2} {
  set fifo u_fe_$band.u_fifo
  foreach flop [get_cells $fifo.u_wr_ptr_sync.meta_r*] {
    set slack [crossing_slack $out -from [get_clocks ${band}_clk] -to $flop]
    puts $crossing "$band write_pointer [get_full_name $flop] $slack"
  }
  set storage [get_cells $fifo.mem_r*]
  if {[llength $storage] > 0} {
    set slack [crossing_slack $out -from $storage -to [get_clocks core_clk]]
    puts $crossing "$band storage_read $fifo.mem_r $slack"
  }
}
close $crossing

set summary [open $out/summary.rpt w]
puts $summary "build $build"
puts $summary "wns [worst_slack -max]"
puts $summary "tns [total_negative_slack -max]"
close $summary
