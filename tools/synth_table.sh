#!/bin/bash
# one line per synthesis folder: cells, macros, area, slack by the layout estimate and of the bare netlist, latest path
# usage: synth_table.sh SYN_DIR TOP...
dir=$1
shift

printf '%-10s %8s %7s %10s %14s %14s  %s\n' top cells macros "area um2" "slack est ps" "slack net ps" "latest path"
for top in "$@"; do
  log=$dir/$top/synth.log
  read -r _ _ _ cells _ macros _ area _ netlist_slack < <(grep '^summary ' "$log" 2> /dev/null)
  estimate=$(sed -n 's/.*\[FLOW-040\].* is met with \([0-9.]*\) ps.*/\1/p; s/.*\[FLOW-040\].* is missed by \([0-9.]*\) ps.*/-\1/p' \
    "$log" 2> /dev/null)
  path=$(sed -n 's/.*\[FLOW-046\] the latest path runs from \(.*\) to \(.*\); report_estimate.*/\1 -> \2/p' "$log" 2> /dev/null)
  if [ -z "$cells" ]; then
    printf '%-10s failed, see %s\n' "$top" "$log"
    continue
  fi
  printf '%-10s %8s %7s %10s %14s %14s  %s\n' "$top" "$cells" "$macros" "$area" "${estimate:-?}" "$netlist_slack" "$path"
done
