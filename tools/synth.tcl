# words: top, output folder, constraints, file lists, Liberty files, defines, parameters, cells left unused,
# modules kept in place, threads
lassign $argv top out sdc lists libs defines parameters dont_use keep threads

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
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl -top $top {*}$options {*}$files

set_design_rules -same_polarity
if {[llength $keep] > 0} {
  set_keep_hierarchy -in_place {*}$keep
}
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

# cells, macros and area of each instance kept in place, and of the top around them
set groups {}
foreach cell [get_cells *] {
  set name [get_name $cell]
  set slash [string first / $name]
  set group [expr {$slash > 0 ? [string range $name 0 [expr {$slash - 1}]] : "-"}]
  set master [get_lib_cells -of_objects $cell]
  if {![dict exists $groups $group]} {
    dict set groups $group {0 0 0.0}
  }
  lassign [dict get $groups $group] count macros area
  incr count
  if {[string match fake* [get_name $master]]} {
    incr macros
  }
  dict set groups $group [list $count $macros [expr {$area + [get_property $master area]}]]
}

set total {0 0 0.0}
foreach group [lsort [dict keys $groups]] {
  lassign [dict get $groups $group] count macros area
  lassign $total all_count all_macros all_area
  set total [list [expr {$all_count + $count}] [expr {$all_macros + $macros}] [expr {$all_area + $area}]]
  if {$group eq "-"} {
    continue
  }
  puts [format "unit %s cells %d macros %d area %.1f" $group $count $macros $area]
  puts "worst to $group"
  report_checks -to [get_cells $group/*] -format full
}
if {[dict size $groups] > 1 && [dict exists $groups -]} {
  lassign [dict get $groups -] count macros area
  puts [format "unit %s cells %d macros %d area %.1f" $top $count $macros $area]
  puts "worst to $top"
  set own {}
  foreach cell [get_cells *] {
    if {[string first / [get_name $cell]] < 0} {
      lappend own $cell
    }
  }
  report_checks -to $own -format full
}
puts "worst to ports"
report_checks -to [all_outputs] -format end
puts "worst paths"
report_checks -group_path_count 10 -format full

lassign $total count macros area
puts [format "summary %s cells %d macros %d area %.1f slack %.1f" $top $count $macros $area [worst_slack -max]]
