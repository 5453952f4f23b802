# words: top, output folder, constraints, file lists, Liberty files, defines, cells left unused, threads
lassign $argv top out sdc lists libs defines dont_use threads

proc list_files {list} {
  set folder [file dirname $list]
  set handle [open $list]
  set words [regsub -all -line {(//|#).*$} [read $handle] ""]
  close $handle
  set files {}
  set nested 0
  foreach word $words {
    if {$word eq "-F"} {
      set nested 1
    } elseif {$nested} {
      lappend files {*}[list_files [file join $folder $word]]
      set nested 0
    } else {
      lappend files [file normalize [file join $folder $word]]
    }
  }
  return $files
}

# standard cells first, since the first library sets the time unit
foreach lib $libs {
  read_liberty $lib
}

if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

set files {}
foreach list $lists {
  foreach file [list_files $list] {
    if {[lsearch -exact $files $file] < 0} {
      lappend files $file
    }
  }
}
set options {}
foreach define $defines {
  lappend options -define $define
}
read_rtl -top $top {*}$options {*}$files

set_design_rules -same_polarity
set_thread_count $threads
link_design $top
read_sdc -read_dir [file dirname $sdc] $sdc

file mkdir $out
synthesize -stages $out/stages
write_netlist $out/$top.v

# reports
report_results
report_estimate -path_count 1
report_cell_usage
report_checks -path_count 1 -format full

set area 0.0
set macros 0
foreach cell [get_cells *] {
  set master [get_lib_cells -of_objects $cell]
  set area [expr {$area + [get_property $master area]}]
  if {[string match fake* [get_name $master]]} {
    incr macros
  }
}
puts [format "summary %s cells %d macros %d area %.1f slack %.1f" $top [llength [get_cells *]] $macros $area \
  [worst_slack -max]]
