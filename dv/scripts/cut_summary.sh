#!/bin/bash
# totals of the power-cut chains in one folder, with the seed and cut cycle of every failure
# usage: cut_summary.sh DIR CUTS CAMPAIGN SEED...
# CUTS is the number of runs asked of each chain and CAMPAIGN the cuts the campaign needs in all;
# it passes only when every asked run was made and passed and they reach CAMPAIGN, so a campaign
# that was stopped, is still running or was asked for fewer cuts never prints as a pass
out=$1
cuts_asked=$2
campaign=$3
shift 3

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
cpu_seconds=0
timed=0
writes_list=
trims_total=0
victim_cuts=0
phases=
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
        line=$(grep -m1 'cut summary:' "$log")
        if [ -n "$line" ]; then
          read -r writes trims victims phase < <(echo "$line" | sed -n \
            's/.*cut summary: \([0-9]*\) writes and \([0-9]*\) trims .*, \([0-9]*\) GC victims, dump phase \([0-9]*\).*/\1 \2 \3 \4/p')
          writes_list="$writes_list ${writes:-none}"
          trims_total=$((trims_total + ${trims:-0}))
          [ "${victims:-0}" -gt 0 ] && victim_cuts=$((victim_cuts + 1))
          phases="$phases ${phase:-none}"
        else
          writes_list="$writes_list none"
          phases="$phases none"
        fi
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
    while read -r index took cpu; do
      seconds=$((seconds + took))
      cpu_seconds=$(awk -v a="$cpu_seconds" -v b="${cpu:-0}" 'BEGIN { print a + b }')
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
if [ -n "$writes_list" ]; then
  missing=$(echo $writes_list | tr ' ' '\n' | grep -c none)
  echo $writes_list | tr ' ' '\n' | grep -v none | sort -n | awk -v trims=$trims_total -v victims=$victim_cuts \
    -v missing=$missing '
    { w[++n] = $1; sum += $1
      if ($1 == 0) b0++; else if ($1 < 50) b1++; else if ($1 < 200) b2++; else if ($1 < 500) b3++; else b4++ }
    END {
      printf "writes acknowledged before the cut, cuts under traffic: 0: %d, 1 to 49: %d, 50 to 199: %d, 200 to 499: %d, 500 or more: %d", b0, b1, b2, b3, b4
      if (missing > 0) printf ", no cut summary line: %d", missing
      printf "\n"
      if (n > 0) {
        printf "writes per cut: min %d, median %d, mean %d, max %d; trims per cut: mean %d; cuts with a GC victim in the run: %d\n", w[1], w[int((n + 1) / 2)], sum / n, w[n], trims / n, victims
      }
    }'
  echo "dump phase at power-off:$(echo $phases | tr ' ' '\n' | sort | uniq -c | awk '{ printf " %s in %d cuts,", $2, $1 }' | sed 's/,$//')"
fi
if [ $timed -gt 0 ]; then
  echo "time per run: $((seconds / timed)) s of wall time and $(awk -v c="$cpu_seconds" -v n=$timed \
    'BEGIN { printf "%.1f", c / n }') s of processor time on average over $timed runs"
fi
if [ $failed -eq 0 ] && [ $unfinished -eq 0 ] && [ $runs -eq $asked ] && [ $runs -ge "$campaign" ]; then
  echo "power-cut campaign: PASS"
  exit 0
fi
if [ $failed -eq 0 ] && [ $unfinished -eq 0 ] && [ $runs -eq $asked ]; then
  echo "power-cut campaign: FAIL (every run asked passed, but $runs runs are fewer than the $campaign of the campaign)"
  exit 1
fi
echo "power-cut campaign: FAIL ($runs of $asked runs made, $failed failed)"
exit 1
