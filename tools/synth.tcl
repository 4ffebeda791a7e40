lassign $argv top file_list sdc out_dir threads
set libraries [lrange $argv 5 end]

# FILE LIST
# Reads +define+, +incdir+, -f and source lines, as the simulators do.
proc read_file_list {path} {
  global sources defines includes
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all {//[^\n]*} $text {} text
  foreach word $text {
    if {[string match {+define+*} $word]} {
      foreach item [lrange [split $word +] 2 end] {
        if {$item ne ""} { lappend defines $item }
      }
    } elseif {[string match {+incdir+*} $word]} {
      foreach item [lrange [split $word +] 2 end] {
        if {$item ne ""} { lappend includes $item }
      }
    } elseif {$word eq "-f"} {
      set expect_list 1
    } elseif {[info exists expect_list]} {
      unset expect_list
      read_file_list $word
    } else {
      lappend sources $word
    }
  }
}

set sources {}
set defines {PF_ASAP7_MACROS}
set includes {}
read_file_list $file_list

# READ
set_thread_count $threads
foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
set_reset_inputs rst_ni

set options [list -top $top]
foreach item $includes { lappend options -include $item }
foreach item $defines { lappend options -define $item }
# Parameters of the top, for a piece laid out alone with those of its instances
if {[info exists ::env(PF_SYNTH_PARAMETERS)]} {
  foreach item $::env(PF_SYNTH_PARAMETERS) { lappend options -parameter $item }
}
read_rtl {*}$options {*}$sources
link_design $top
read_sdc $sdc

# SYNTHESIS
# Build buffer trees on nets that reach four or more register or macro pins,
# as placement will. Left to layout, those nets are timed unbuffered and the
# setup report then shows fan-out, not logic depth.
set_layout_estimate -figures {pin_trees 4}
synthesize -stages $out_dir/stages

# RESULTS
file mkdir $out_dir
write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_wns -max > $out_dir/wns.rpt
report_tns -max > $out_dir/tns.rpt
report_checks -path_delay max -path_count 20 > $out_dir/setup.rpt
report_checks -path_delay min -path_count 20 > $out_dir/hold.rpt
