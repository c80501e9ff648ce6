# Synthesis of vy_l1t_top at the ASAP7 slow corner with gatesyn.
# usage: gatesyn tools/synth.tcl OUT_DIR [TOP]
set root [file normalize [file join [file dirname [info script]] ..]]
set out [file normalize [lindex $argv 0]]
set top [expr {[llength $argv] > 1 ? [lindex $argv 1] : "vy_l1t_top"}]
file mkdir $out
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]

set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Standard cells first, since the first library sets the units, then macros
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty -dont_use $dont_use [file join $lib_dir $name]
}
read_liberty [file join $lib_dir fakeram7_64x256.lib] [file join $lib_dir fakeram7_256x256.lib]

# File list, expanded with paths relative to each list
proc expand_list {path} {
  set files {}
  set dir [file dirname $path]
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} continue
    if {[string match "-F *" $line]} {
      lappend files {*}[expand_list [file join $dir [string trim [string range $line 3 end]]]]
    } else {
      lappend files [file normalize [file join $dir $line]]
    }
  }
  close $handle
  return $files
}

set sources [expand_list [file join $root rtl vy_l1t.f]]
read_rtl -top $top -include [file join $root rtl common] -define VY_ASAP7_MACROS=1 {*}$sources
read_sdc [file join $root syn vy_l1t.sdc]

synthesize

report_results > [file join $out results.rpt]
report_design_area > [file join $out area.rpt]
report_cell_usage > [file join $out cells.rpt]
report_memories > [file join $out memories.rpt]
report_checks -path_count 50 > [file join $out paths.rpt]
report_checks -path_count 1000000 -format end > [file join $out endpoints.rpt]
report_wns > [file join $out wns.rpt]
report_tns > [file join $out tns.rpt]
write_netlist [file join $out $top.v]
