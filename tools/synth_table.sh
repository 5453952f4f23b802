#!/bin/bash
# one line per synthesis folder: cells, macros, area, slack by the layout estimate and of the bare netlist, latest path;
# then, where units were kept apart, one line per unit and the ten worst paths of the bare netlist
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

for top in "$@"; do
  log=$dir/$top/synth.log
  grep -q '^unit ' "$log" 2> /dev/null || continue
  echo
  echo "$top by unit, slack of the bare netlist at the unit's own endpoints, largest fan-out on that path"
  awk '
    BEGIN { printf "%-12s %8s %7s %10s %10s %7s  %s\n", "unit", "cells", "macros", "area um2", "slack ps", "fan-out", "worst endpoint" }
    /^unit / { name = $2; cells[name] = $4; macros[name] = $6; area[name] = $8; order[++count] = name; next }
    /^worst paths/ { target = ""; next }
    /^worst to / { target = $3; slack[target] = "?"; fanout[target] = ""; endpoint[target] = "no timed endpoint"; next }
    target != "" && /^Endpoint .*, slack -?[0-9.]+/ {
      line = $0
      sub(/^Endpoint /, "", line)
      split(line, parts, ", slack ")
      endpoint[target] = parts[1]
      split(parts[2], rest, ",")
      slack[target] = sprintf("%.1f", rest[1])
      next
    }
    target != "" && / -> / && $4 + 0 > fanout[target] + 0 { fanout[target] = $4 + 0 }
    END {
      for (i = 1; i <= count + 1; i++) {
        name = (i <= count) ? order[i] : "ports"
        printf "%-12s %8s %7s %10s %10s %7s  %s\n", name, cells[name], macros[name], area[name], slack[name], fanout[name], \
          endpoint[name]
      }
    }' "$log"

  echo
  echo "$top ten worst paths of the bare netlist (depth in cells after the start, largest fan-out on the path)"
  awk '
    function flush() {
      if (end != "") {
        printf "%2d %10.1f %6d %7d  %s -> %s\n", ++rank, slack, depth, fanout, start, end
      }
      end = ""
    }
    BEGIN { printf "%2s %10s %6s %7s  %s\n", "", "slack ps", "depth", "fan-out", "path" }
    /^worst paths/ { inside = 1; next }
    !inside { next }
    /^summary / { flush(); exit }
    /^Endpoint / {
      flush()
      line = $0
      sub(/^Endpoint /, "", line)
      split(line, parts, ", slack ")
      end = parts[1]
      slack = parts[2] + 0
      depth = 0
      fanout = 0
      next
    }
    /^Startpoint / {
      start = $2
      sub(/,$/, "", start)
      # a register start has its clock to output arc as the first row
      depth = (start ~ /\/CLK$/) ? -1 : 0
      next
    }
    / -> / && end != "" {
      depth++
      if ($4 + 0 > fanout) fanout = $4 + 0
    }
    END { flush() }' "$log"
done
