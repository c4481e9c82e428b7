# The NAME=VALUE words override parameters of TOP, so that a unit can be built
# alone with the parameters one build gives it. A file list may hold -f, +incdir+
# and -y lines; a -y folder is searched for modules by file name.
set parameters [lassign $argv top file_list sdc out_dir]
file mkdir $out_dir

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/fakeregfile_128x64.lib \
  $lib_dir/fakeram7_2048x39.lib]
read_liberty $libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# FILE LIST
set sources [list]
set includes [list]
set library_dirs [list]
proc read_file_list {path} {
  upvar #0 sources sources includes includes library_dirs library_dirs
  set handle [open $path]
  set lines [split [read $handle] "\n"]
  close $handle
  foreach line $lines {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} { continue }
    if {[string match "+incdir+*" $line]} {
      lappend includes [string range $line 8 end]
    } elseif {[string match "-f *" $line]} {
      read_file_list [string trim [string range $line 3 end]]
    } elseif {[string match "-y *" $line]} {
      lappend library_dirs [string trim [string range $line 3 end]]
    } else {
      if {![file exists $line]} { error "missing source $line in $path" }
      lappend sources $line
    }
  }
}
read_file_list $file_list

set read_args [list]
foreach dir $includes { lappend read_args -include $dir }
foreach dir $library_dirs { lappend read_args -library_dir $dir }
foreach parameter $parameters { lappend read_args -parameter $parameter }

# SYNTHESIS
set_design_rules -same_polarity
read_rtl -top $top {*}$read_args {*}$sources
read_sdc $sdc
synthesize -effort high -goal speed -stages $out_dir/stages

# REPORTS
# Every timing report is taken at the constrained period (-as_given), so a
# missed clock never shows as a relaxed one.
write_verilog $out_dir/$top.v
report_wns -max -as_given > $out_dir/wns.rpt
report_worst_slack -max -as_given > $out_dir/worst_slack.rpt
report_tns -max -as_given > $out_dir/tns.rpt
report_checks -path_count 20 -group_path_count 20 -as_given > $out_dir/timing.rpt
report_checks -path_count 200 -format end -as_given > $out_dir/endpoints.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_memories > $out_dir/memories.rpt
stat > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_results
