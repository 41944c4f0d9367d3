# Synthesis of one build at the slow corner
#   gatesyn tools/synth.tcl BUILD FILE_LIST OUT_DIR, with the settings in the environment

lassign $argv build file_list out_dir
if {$out_dir eq ""} {
  error "usage: gatesyn tools/synth.tcl BUILD FILE_LIST OUT_DIR"
}

proc need_env {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    error "synth: $name is not set"
  }
  return $::env($name)
}

proc need_file {path} {
  if {![file isfile $path]} {
    error "synth: cannot read $path"
  }
  return $path
}

# Read a file list of sources, nested lists, -G parameters and -D defines, with paths
# from the folder of the list
proc read_file_list {path} {
  set words {}
  set handle [open [need_file $path]]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$|#.*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  set base [file dirname $path]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    switch -glob -- $word {
      -F - -f { read_file_list [file join $base [lindex $words [incr i]]] }
      -G* { lappend ::rtl_options -parameter [string range $word 2 end] }
      -D* { lappend ::rtl_options -define [string range $word 2 end] }
      -* - +* { error "synth: $path: option $word is not understood" }
      default { lappend ::rtl_files [need_file [file join $base $word]] }
    }
  }
}

file mkdir $out_dir
set start [clock seconds]
puts "synth: $build build from $file_list into $out_dir"

# Libraries, standard cells first so that they set the units
set_thread_count [need_env SYNTH_THREADS]
foreach lib [concat [need_env WC_LIB_FILES] [need_env ADDITIONAL_LIBS]] {
  read_liberty [need_file $lib]
}
set_dont_use [need_env DONT_USE_CELLS]

# Layers and cell sizes for the wire estimate
set lefs [concat [need_env TECH_LEF] [need_env SC_LEF] [need_env ADDITIONAL_LEFS]]
read_lef {*}[lmap lef $lefs {need_file $lef}]
flow_source [need_file [need_env SET_RC_TCL]]

# Design, with registers kept in their written polarity for equivalence checks
set_reset_inputs i_rst_n
set_design_rules -same_polarity
set rtl_files {}
set rtl_options {}
foreach define [need_env VERILOG_DEFINES] {
  lappend rtl_options -define [regsub {^-D} $define {}]
}
read_file_list $file_list
read_rtl -top [need_env DESIGN_NAME] {*}$rtl_options {*}$rtl_files
read_sdc [need_file [need_env SDC_FILE]]

puts "synth: $build build, synthesizing [llength $rtl_files] files"
synthesize

# Reports
puts "synth: $build build, writing reports"
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_checks -path_count 1000000 -format end > $out_dir/endpoints.rpt
report_checks -path_count 1000000 -slack_max 0 -digits 0 > $out_dir/failing.rpt
report_checks -path_count 20 -digits 0 > $out_dir/paths.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
write_netlist $out_dir/netlist.v

puts "synth: $build build done in [expr {[clock seconds] - $start}] s"
