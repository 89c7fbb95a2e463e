# Synthesis of one unit for the layout, run as: gatesyn tools/pnr_synth.tcl ROOT TOP PARAMETERS OUT THREADS SDC

lassign $argv root top unit_parameters out threads sdc

set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set lef_dir $platform/lef

# SOURCE LIST
proc read_list {path} {
  set folder [file dirname $path]
  set words {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    lappend words [file join $folder $line]
  }
  close $channel
  return $words
}

set sources [read_list $root/rtl/mls_gnss.f]
set parameters {}
foreach word $unit_parameters {
  lappend parameters -parameter $word
}

# LIBRARIES
# Standard cells first, because the first file sets the time unit (ps). The
# macros are cells of their own Liberty files and stay black boxes.
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}
set macro_libs {}
set macro_lefs {}
foreach path [lsort [glob $root/rtl/macros/*.sv]] {
  set macro [file rootname [file tail $path]]
  lappend macro_libs $lib_dir/$macro.lib
  lappend macro_lefs $lef_dir/$macro.lef
}

read_liberty {*}$cell_libs {*}$macro_libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
read_lef -tech $lef_dir/asap7_tech_1x_201209.lef
read_lef -library $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef {*}$macro_lefs

# DESIGN
# Registers keep their polarity so that the equivalence check pairs them.
set_thread_count $threads
set_memory_limit 4096
set_design_rules -same_polarity
read_rtl -top $top {*}$parameters {*}$sources
read_sdc $sdc

write_reference -findings $out/ref.found $out/ref/$top.v
synthesize -stages $out/stages

# RESULTS
write_netlist $out/$top.v
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_estimate -path_count 4 > $out/estimate.rpt
