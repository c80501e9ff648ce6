# Hold of the gatesyn netlist at the ASAP7 fast corner, in laypnr, under ideal
# clocks and without wires. gatesyn times setup only.
# usage: SYNTH_DIR=OUT_DIR SYNTH_TOP=TOP laypnr -exit tools/synth_hold.tcl
set root [file normalize [file join [file dirname [info script]] ..]]
set out [file normalize $::env(SYNTH_DIR)]
set top $::env(SYNTH_TOP)
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]

foreach name {
  asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz
  fakeram7_64x256.lib
} {
  read_liberty [file join $lib_dir $name]
}
read_verilog [file join $out $top.v]
link_design $top
read_sdc [file join $root syn vy_l1t.sdc]

set handle [open [file join $out hold_wns.rpt] w]
puts $handle [format "worst hold slack %.1f" [worst_slack -min]]
close $handle
report_tns -min -digits 1 > [file join $out hold_tns.rpt]
report_checks -path_delay min -group_path_count 50 -digits 1 > [file join $out hold_paths.rpt]
report_checks -path_delay min -format end -group_path_count 100000000 -endpoint_path_count 1 \
  -digits 1 -no_line_splits > [file join $out hold_endpoints.rpt]
