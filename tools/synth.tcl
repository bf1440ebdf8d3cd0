# words: top, file list, output folder, constraints, platform folder, macros
lassign $argv top file_list out_dir sdc platform_dir
set macros [lrange $argv 5 end]

proc list_files {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[lindex $line 0] eq "-f"} {
      lappend files {*}[list_files [lindex $line 1]]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

# slow corner, cells before macros because the first library sets the time unit
set lib_dir $platform_dir/lib/NLDM
set cell_libs [lsort [glob $lib_dir/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]]
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $cell_libs
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

set_thread_count 2
# dof_ram reports the shape and capacity of every macro array to the log
read_rtl -top $top -define DOF_RAM_REPORT=1 {*}[list_files $file_list]
read_sdc $sdc
synthesize -effort high

file mkdir $out_dir
write_verilog $out_dir/$top.v
report_checks -path_count 5 > $out_dir/timing.rpt
report_checks -format end -path_count 5000 > $out_dir/endpoints.rpt
report_checks -from [all_inputs] -path_count 5 > $out_dir/inputs.rpt
report_wns > $out_dir/wns.rpt
report_tns > $out_dir/tns.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
