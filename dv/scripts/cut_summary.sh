#!/bin/bash
# totals of the power-cut chains in one folder, with the seed and cut cycle of every failure
# usage: cut_summary.sh DIR CUTS SEED...
# CUTS is the number of runs asked of each chain; the campaign passes only when every asked run
# was made and passed, so a campaign that was stopped or is still running never prints as a pass
out=$1
cuts_asked=$2
shift 2

asked=$((cuts_asked * $#))
runs=0
passed=0
failed=0
unfinished=0
not_started=
traffic_cuts=0
traffic_passed=0
gc_cuts=0
mount_cuts=0
shutdowns=0
no_end=0
seconds=0
timed=0
for seed in "$@"; do
  list=$out/$seed/runs
  if [ -f "$list" ]; then
    while read -r index run_seed cycle verdict why; do
      runs=$((runs + 1))
      log=$out/$seed/cut$index/log
      if grep -q 'cycles into the mount' "$log" 2>/dev/null; then
        mount_cuts=$((mount_cuts + 1))
      elif grep -q 'shutdown requested at cycle' "$log" 2>/dev/null; then
        shutdowns=$((shutdowns + 1))
      elif grep -q 'power cut at cycle' "$log" 2>/dev/null; then
        traffic_cuts=$((traffic_cuts + 1))
        relocations=$(sed -n 's/.*GC victims, \([0-9]*\) GC relocations.*/\1/p' "$log" | tail -1)
        [ "${relocations:-0}" -gt 0 ] && gc_cuts=$((gc_cuts + 1))
        [ "$verdict" = PASS ] && traffic_passed=$((traffic_passed + 1))
      else
        no_end=$((no_end + 1))
      fi
      if [ "$verdict" = PASS ]; then
        passed=$((passed + 1))
      else
        failed=$((failed + 1))
        echo "FAIL  seed $seed cut $((index + 1)), run seed $run_seed, cut cycle $cycle: $why ($log)"
      fi
    done < "$list"
  fi
  if [ -f "$out/$seed/times" ]; then
    while read -r index took; do
      seconds=$((seconds + took))
      timed=$((timed + 1))
    done < "$out/$seed/times"
  fi
  result=$(cat "$out/$seed/result" 2>/dev/null)
  if [ -z "$result" ]; then
    unfinished=$((unfinished + 1))
    made=0
    [ -f "$list" ] && made=$(wc -l < "$list")
    if [ "$made" -gt 0 ]; then
      echo "UNFINISHED  seed $seed: $made of $cuts_asked runs made"
    else
      not_started="$not_started $seed"
    fi
  elif [ "$result" != PASS ] && ! grep -q FAIL "$list" 2>/dev/null; then
    failed=$((failed + 1))
    echo "FAIL  seed $seed: ${result#FAIL }"
  fi
done

if [ -n "$not_started" ]; then
  echo "NOT STARTED  seeds$not_started"
fi
if [ $# -eq 0 ]; then
  echo "no seeds found"
  failed=$((failed + 1))
fi
echo "power-cut runs: $runs of $asked asked ($# seeds of $cuts_asked runs), $passed passed, $failed failed," \
  "$unfinished chains unfinished"
echo "ends: $traffic_cuts cuts under traffic ($traffic_passed passed, $gc_cuts after GC relocations in the run)," \
  "$mount_cuts cuts during a mount, $shutdowns shutdowns, $no_end runs with no cut or shutdown"
if [ $timed -gt 0 ]; then
  echo "wall time: $((seconds / timed)) s per run on average over $timed runs"
fi
if [ $failed -eq 0 ] && [ $unfinished -eq 0 ] && [ $runs -eq $asked ]; then
  echo "power-cut campaign: PASS"
  exit 0
fi
echo "power-cut campaign: FAIL ($runs of $asked runs made, $failed failed)"
exit 1
