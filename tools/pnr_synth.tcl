# synthesis of a layout's netlist at the slow corner, with the stages that
# guide the equivalence checker
# argv: top file_list sdc out_dir keep_prefix ?-parameter name=value..?
# ?boxes box_lib..?, boxes separated by commas; keep_prefix is the unit's
# instance path in rpk_top with its dot, or - for none
lassign $argv top file_list sdc out_dir keep_prefix
set rest [lrange $argv 5 end]
set params {}
while {[lindex $rest 0] eq "-parameter"} {
  lappend params [lindex $rest 1]
  set rest [lrange $rest 2 end]
}
set box [lindex $rest 0]
set box_libs [lrange $rest 1 end]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach name {AO INVBUF OA SIMPLE} {
  read_liberty [glob $lib_dir/asap7sc7p5t_${name}_RVT_SS_nldm_*.lib*]
}
read_liberty [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
# macros come last, since the first library sets the units
read_liberty $lib_dir/fakeram7_2048x39.lib
foreach lib $box_libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set files {}
set fh [open $file_list]
foreach word [split [read $fh]] {
  if {$word eq ""} continue
  if {[string match +incdir+* $word]} {
    read_rtl -include [string range $word 8 end]
  } else {
    lappend files $word
  }
}
close $fh
set_design_rules -same_polarity -apart_behind_keeps
foreach name [split $box ,] {
  read_rtl -blackbox $name
}
foreach param $params {
  read_rtl -parameter $param
}
read_rtl -top $top -ignore_assertions {*}$files
read_sdc $sdc

# the unit's own lines of the keep list of rpk_top, its instance path taken off;
# with boxes, names inside a box are left to the box's own layout
set keep_list [file join [file dirname [info script]] keep_rpk_top.txt]
if {$keep_prefix ne "-"} {
  set fh [open $keep_list]
  set kept 0
  foreach line [split [read $fh] "\n"] {
    if {$line eq "" || [string match #* $line]} continue
    foreach name $line {
      if {[string is integer -strict $name]} continue
      if {[string first $keep_prefix $name] != 0} continue
      set name [string range $name [string length $keep_prefix] end]
      if {$box ne "" && [string first . $name] >= 0} continue
      set cells [get_cells [list "$name\[*" "$name\$*"]]
      if {[llength $cells] == 0} {
        error "keep list: no register $name"
      }
      set_dont_touch $cells
      incr kept
    }
  }
  close $fh
  puts "keep list: $kept names of $keep_prefix"
}
if {[info exists ::env(PNR_SYN_THREADS)]} {
  set_thread_count $::env(PNR_SYN_THREADS)
} else {
  set_thread_count 4
}
file mkdir $out_dir
synthesize -effort medium -stages $out_dir/${top}_stages
write_netlist $out_dir/$top.v
report_cell_usage
report_design_area
report_worst_slack -max
