# synthesis of one build at the slow corner
# argv: top file_list sdc out_dir
lassign $argv top file_list sdc out_dir
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach name {AO INVBUF OA SIMPLE} {
  read_liberty [glob $lib_dir/asap7sc7p5t_${name}_RVT_SS_nldm_*.lib*]
}
read_liberty [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
# SRAM macros come last, since the first library sets the units
read_liberty $lib_dir/fakeram7_2048x39.lib
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# file lists may name other lists with -f
proc read_file_list {file_list} {
  set files {}
  set fh [open $file_list]
  set words [split [read $fh]]
  close $fh
  set nested 0
  foreach word $words {
    if {$word eq ""} continue
    if {$nested} {
      lappend files {*}[read_file_list $word]
      set nested 0
    } elseif {$word eq "-f"} {
      set nested 1
    } elseif {[string match +incdir+* $word]} {
      read_rtl -include [string range $word 8 end]
    } else {
      lappend files $word
    }
  }
  return $files
}
set files {}
foreach file [read_file_list $file_list] {
  if {$file ni $files} {
    lappend files $file
  }
}
# registers behind a kept pair stay apart too
set_design_rules -same_polarity -apart_behind_keeps
read_rtl -top $top -ignore_assertions {*}$files
read_sdc $sdc

# Each copy of a duplicated or complemented register is kept on its own. A list that
# holds every copy would let them be joined.
set keep_list [file join [file dirname [info script]] keep_$top.txt]
if {[file exists $keep_list]} {
  set fh [open $keep_list]
  foreach line [split [read $fh] "\n"] {
    if {$line eq "" || [string match #* $line]} continue
    foreach name $line {
      if {[string is integer -strict $name]} continue
      set cells [get_cells [list "$name\[*" "$name\$*"]]
      if {[llength $cells] == 0} {
        error "keep list: no register $name"
      }
      set_dont_touch $cells
    }
  }
  close $fh
}
# the machine is shared, so the thread count is set by the make include
set threads 4
if {[info exists ::env(SYN_THREADS)]} {
  set threads $::env(SYN_THREADS)
}
set_thread_count $threads

# The path report times wires by fan-out alone, which is slower on wide nets
# than the layout estimate that synthesis works to. A derate of 15% on the
# estimate makes synthesis build for the report's timing too.
set_layout_estimate -figures {derate 0.15}
synthesize -effort medium
file mkdir $out_dir
write_netlist $out_dir/$top.v
report_cell_usage
report_design_area
report_worst_slack -max
report_checks -path_count 1
report_checks -path_count 20 -format end
# the reset's paths on their own, which the slack check reads; a cut reset shows no slack here
puts "reset paths of $top"
report_checks -from [get_ports rst_n] -path_count 5 -format end
# the layout estimate behind FLOW-040: its figures and latest paths
report_estimate -path_count 4
