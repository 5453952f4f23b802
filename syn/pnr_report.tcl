source $::env(SCRIPTS_DIR)/load.tcl

# worst slack of any path group at one corner, to four places so that a slack just under zero does not print as 0.00
proc corner_slack {corner delay} {
  set file [file join $::env(REPORTS_DIR) slack_${corner}_$delay.rpt]
  report_checks -path_delay $delay -scenes $corner -format slack_only -digits 4 > $file
  set handle [open $file]
  set worst ""
  foreach line [split [read $handle] "\n"] {
    if {[llength $line] == 2 && [string is double -strict [lindex $line 1]]} {
      set slack [lindex $line 1]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  close $handle
  return $worst
}

load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# the router writes one violation per line that names its type; without its report the count is unknown, and the
# line says so in place of a number so that the check fails
set report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $report]} {
  set violations 0
  set handle [open $report]
  foreach line [split [read $handle] "\n"] {
    if {[string match "violation type:*" [string trim $line]]} {
      incr violations
    }
  }
  close $handle
} else {
  set violations unknown
  puts "router report [file tail $report] is missing"
}

puts "pnr $::env(DESIGN_NAME) instances [llength [[ord::get_db_block] getInsts]] unrouted $unrouted drc $violations"

# every port but the clock needs a minimum and a maximum delay of its own
set constraints [file join $::env(REPORTS_DIR) port_delays.sdc]
write_sdc $constraints
set handle [open $constraints]
set delays {}
foreach line [split [read $handle] "\n"] {
  if {[regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports \{(.*)\}\]$} $line -> kind bound port] ||
      [regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports ([^ ]*)\]$} $line -> kind bound port]} {
    dict set delays $kind,$bound,$port 1
  }
}
close $handle
set ports 0
set undelayed 0
foreach {kind list} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $list {
    set name [get_full_name $port]
    incr ports
    if {![dict exists $delays $kind,min,$name] || ![dict exists $delays $kind,max,$name]} {
      incr undelayed
      puts "port $name lacks a minimum or maximum $kind delay"
    }
  }
}
puts "pnr $::env(DESIGN_NAME) ports $ports without both delays $undelayed"

foreach corner $::env(CORNERS) {
  puts "pnr $::env(DESIGN_NAME) corner $corner setup [corner_slack $corner max] hold [corner_slack $corner min]"
}
report_checks -path_delay max -group_path_count 1 -format full_clock_expanded
report_checks -path_delay min -group_path_count 1 -format full_clock_expanded
