# synthesis of a layout's netlist at the slow corner, with the stages that
# guide the equivalence checker
# argv: top file_list sdc out_dir ?boxes box_lib..?, boxes separated by commas
lassign $argv top file_list sdc out_dir box
set box_libs [lrange $argv 5 end]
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
read_rtl -top $top -ignore_assertions {*}$files
read_sdc $sdc

# kept register pairs, but for those inside the box, which its own layout holds
set keep_list [file join [file dirname [info script]] keep_$top.txt]
if {[file exists $keep_list]} {
  set fh [open $keep_list]
  foreach line [split [read $fh] "\n"] {
    if {$line eq "" || [string match #* $line]} continue
    foreach name $line {
      if {[string is integer -strict $name]} continue
      if {$box ne "" && [regexp {u_mm[01]\.} $name]} continue
      set cells [get_cells [list "$name\[*" "$name\$*"]]
      if {[llength $cells] == 0} {
        error "keep list: no register $name"
      }
      set_dont_touch $cells
    }
  }
  close $fh
}
set_thread_count 4
file mkdir $out_dir
synthesize -effort medium -stages $out_dir/${top}_stages
write_netlist $out_dir/$top.v
report_cell_usage
report_design_area
report_worst_slack -max
