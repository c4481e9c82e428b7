# Synthesis of one build for ASAP7 at the slow corner, with timing and area reports.
# usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR
lassign $argv top file_list sdc out_dir
file mkdir $out_dir

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/fakeregfile_128x64.lib]
read_liberty $libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set sources [list]
set includes [list]
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line]} { continue }
  if {[string match "+incdir+*" $line]} {
    lappend includes [string range $line 8 end]
  } elseif {[string match "-f *" $line]} {
    set nested [open [string range $line 3 end]]
    foreach inner [split [read $nested] "\n"] {
      set inner [string trim $inner]
      if {$inner eq ""} { continue }
      if {[string match "+incdir+*" $inner]} {
        lappend includes [string range $inner 8 end]
      } else {
        lappend sources $inner
      }
    }
    close $nested
  } else {
    lappend sources $line
  }
}
close $handle

set include_args [list]
foreach dir $includes { lappend include_args -include $dir }
set_design_rules -same_polarity
read_rtl -top $top {*}$include_args {*}$sources
read_sdc $sdc
synthesize -effort high -goal speed

write_verilog $out_dir/$top.v
report_wns -max > $out_dir/wns.rpt
report_worst_slack -max > $out_dir/worst_slack.rpt
report_tns -max > $out_dir/tns.rpt
report_checks -path_count 20 -group_path_count 20 > $out_dir/timing.rpt
report_memories > $out_dir/memories.rpt
stat > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_results
